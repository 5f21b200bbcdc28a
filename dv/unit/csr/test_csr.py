"""Unit tests of om_csr: registers, interrupt causes, coalescing, counters and the error logs.

Expected values come from csr_model, which follows the Registers section of the specification.
The bench drives one cycle at a time. Inputs are set after a rising edge, outputs are sampled
in the read-only phase before the next one, so a handshake is seen exactly where it happens.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import csr_model as regs
from csr_model import OKAY, SLVERR, CsrModel
from tb.defs import OM

CLOCK_PS = 2500
TIMEOUT = 64
GEOMETRY = tuple(int(os.environ.get(f"CSR_{name}", default))
                 for name, default in (("TILE_BITS", "4"), ("WORD_BITS", "10"), ("RECORD_BITS", "14"),
                                       ("BUCKET_BITS", "12"), ("GROUP_BITS", "12"), ("SLOT_BITS", "14"),
                                       ("ACL_WORD_BITS", "10"), ("ACL_ROW_BITS", "10")))
GROUP_BITS, SLOT_BITS, ACL_WORD_BITS, ACL_ROW_BITS = GEOMETRY[4:]
INFO_BITS = OM["OM_ERR_INFO_BITS"]
SIDE_PORTS = ("init_done", "pipe_empty", "halted", "halt_code", "halt_opcode", "reset_done", "ring_idle",
              "cmd_cons", "cpl_prod")
PULSE_PORTS = ("doorbell", "ring_reset", "restart")
# registers that leave the block on ports, sampled every cycle
REGISTER_PORTS = ("discard_lo", "discard_hi", "ecmp_enable", "ecmp_base", "ecmp_seed", "acl_enable")
# counters that count their own strobe; the others count error events and scrub passes
COUNT_MASK = (1 << regs.COUNTERS) - 1 & ~(1 << regs.CNT_CORRECTED | 1 << regs.CNT_UNCORRECTABLE
                                          | 1 << regs.CNT_SCRUB_PASSES)


def error_info(event):
    return (event["addr"] << OM["OM_ERRI_ADDR_LSB"] | event["syndrome"] << OM["OM_ERRI_SYND_LSB"]
            | event["codeword"] << OM["OM_ERRI_CW_LSB"] | event["scrub"] << OM["OM_ERRI_SCRUB_BIT"]
            | event["kind"] << OM["OM_ERRI_KIND_LSB"])


def register_ports(model):
    """Values the register ports of REGISTER_PORTS must hold for the model's registers."""
    stored = model.stored
    window = stored[regs.ECMP_WINDOW]
    return {"discard_lo": stored[regs.URPF_DISCARD_LO], "discard_hi": stored[regs.URPF_DISCARD_HI],
            "ecmp_enable": window & regs.ECMP_WINDOW_ENABLE, "ecmp_base": window >> regs.ECMP_WINDOW_BASE_SHIFT,
            "ecmp_seed": stored[regs.ECMP_SEED], "acl_enable": stored[regs.ACL_CTRL] & regs.ACL_CTRL_ENABLE}


def error_event(rng, ram, kind, addr=None):
    return {"ram": ram, "kind": kind, "addr": rng.getrandbits(20) if addr is None else addr,
            "syndrome": rng.getrandbits(8), "codeword": rng.randrange(6) if ram == regs.RAM_ACL_RULE else rng.getrandbits(2),
            "scrub": rng.getrandbits(1)}


class CsrBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CsrModel(*GEOMETRY)
        self.cycle = 0
        self.seen = []
        self.next_events = {}
        self.deferred = []
        self.count_source = None
        self.pass_source = None
        self.slow_responses = True
        self.read_cycle = None

    # one clock cycle
    async def tick(self):
        dut = self.dut
        for update in self.deferred:
            update()
        self.deferred = []

        inputs = self.model.inputs
        for name in SIDE_PORTS:
            getattr(dut, "csr_" + name).value = getattr(inputs, name)
        events = self.next_events
        self.next_events = {}
        dut.csr_cpl_event.value = events.get("completion", 0)
        dut.csr_halt_event.value = events.get("halt", 0)
        dut.csr_cpl_wr_error_event.value = events.get("cpl_write_error", 0)
        dut.csr_reset_done_event.value = events.get("reset_done", 0)
        valid = info = 0
        for event in events.get("errors", ()):
            valid |= 1 << event["ram"]
            info |= error_info(event) << (INFO_BITS * event["ram"])
        dut.csr_err_valid.value = valid
        dut.csr_err_info.value = info
        counts = self.count_source() if self.count_source else 0
        dut.csr_cnt_inc.value = counts
        passes = self.pass_source() if self.pass_source else 0
        dut.csr_scrub_pass.value = passes

        await ReadOnly()
        sample = {name: int(getattr(dut, "s_axil_" + name).value)
                  for name in ("awready", "wready", "bvalid", "bresp", "arready", "rvalid", "rdata", "rresp")}
        sample["irq"] = int(dut.irq.value)
        for name in REGISTER_PORTS:
            sample[name] = int(getattr(dut, "csr_" + name).value)
        for name in PULSE_PORTS:
            if int(getattr(dut, "csr_" + name).value):
                self.seen.append((name, 1))
        if int(dut.csr_cmd_cons_wr.value):
            self.seen.append(("cmd_cons_wr", int(dut.csr_cmd_cons_wdata.value)))

        # events take effect at this edge, after any read it completes; counter steps of the cycle
        # before are added at this edge, and this cycle's steps at the next
        self.deferred.append(self.model.apply_counter_steps)
        self.deferred.append(lambda errors=events.get("errors", ()): self.model.error_events(errors))
        for cause, name in ((regs.INT_RING_HALT, "halt"), (regs.INT_CPL_WRITE_ERROR, "cpl_write_error"),
                            (regs.INT_RING_RESET_DONE, "reset_done")):
            if events.get(name):
                self.deferred.append(lambda cause=cause: self.model.raise_cause(cause))
        if counts:
            self.deferred.append(lambda counts=counts: self.add_counts(counts))
        if passes:
            self.deferred.append(lambda passes=passes: self.add_passes(passes))

        await RisingEdge(dut.clk)
        self.cycle += 1
        return sample

    def add_counts(self, counts):
        for index in range(regs.COUNTERS):
            if counts >> index & 1 and index != regs.CNT_SCRUB_PASSES:
                self.model.counter_steps[index] += 1

    def set_counter(self, index, value):
        # backdoor: the low half, the high half and no carry pending
        self.dut.cnt_low_q[index].value = value & 0xFFFFFFFF
        self.dut.cnt_high_q[index].value = value >> 32
        self.dut.cnt_carry_q[index].value = 0

    def add_passes(self, passes):
        # one count per RAM whose scrubber ended a pass in this cycle
        self.model.counter_steps[regs.CNT_SCRUB_PASSES] += bin(passes).count("1")

    async def idle(self, cycles=1):
        for _ in range(cycles):
            await self.tick()
        for update in self.deferred:
            update()
        self.deferred = []

    # reset and start
    async def reset(self, cycles=3, valid_in_reset=True):
        dut = self.dut
        dut.rst_n.value = 0
        self.drive_idle_axi()
        if valid_in_reset:
            # requests offered while the block is held in reset must not be taken
            dut.s_axil_awvalid.value = 1
            dut.s_axil_wvalid.value = 1
            dut.s_axil_arvalid.value = 1
            dut.s_axil_bready.value = 1
            dut.s_axil_rready.value = 1
        for cycle in range(cycles):
            if cycle == cycles - 1:
                self.drive_idle_axi()
            sample = await self.tick()
            quiet = all(sample[name] == 0 for name in ("awready", "wready", "arready", "bvalid", "rvalid", "irq"))
            assert quiet, f"AXI4-Lite ready or valid, or irq, high in reset: {sample}"
        dut.rst_n.value = 1
        self.next_events = {}
        self.deferred = []
        self.model.reset()
        self.seen = []

    def drive_idle_axi(self):
        dut = self.dut
        for name in ("awvalid", "awaddr", "awprot", "wvalid", "wdata", "wstrb", "bready", "arvalid", "araddr",
                     "arprot", "rready"):
            getattr(dut, "s_axil_" + name).value = 0

    # AXI4-Lite master
    def ready_now(self):
        return 1 if not self.slow_responses else int(self.rng.random() < 0.6)

    async def write(self, offset, data, strobes=0xF, expect=None):
        dut = self.dut
        self.check_quiet_pulses()
        dut.s_axil_awaddr.value = offset
        dut.s_axil_awprot.value = self.rng.getrandbits(3)
        dut.s_axil_wdata.value = data
        dut.s_axil_wstrb.value = strobes
        # the data may trail the address by a cycle or two
        address_taken = data_taken = False
        data_delay = self.rng.choice((0, 0, 0, 1, 2)) if self.slow_responses else 0
        dut.s_axil_awvalid.value = 1
        for cycle in range(TIMEOUT):
            if cycle == data_delay and not data_taken:
                dut.s_axil_wvalid.value = 1
            sample = await self.tick()
            if sample["awready"] and not address_taken:
                address_taken = True
                dut.s_axil_awvalid.value = 0
            if sample["wready"] and not data_taken and cycle >= data_delay:
                data_taken = True
                dut.s_axil_wvalid.value = 0
            if address_taken and data_taken:
                break
        else:
            raise AssertionError(f"write to {offset:#05x} not accepted in {TIMEOUT} cycles")
        expected = self.model.write(offset, data, strobes)
        response = await self.response("b")
        assert response["bresp"] == expected, \
            f"write {data:#010x} strobes {strobes:#x} to {offset:#05x}: BRESP {response['bresp']}, expected {expected}"
        if expect is not None:
            assert expected == expect, f"test expects response {expect} for {offset:#05x}, model gives {expected}"
        await self.idle(1)
        pulses, self.model.pulses = self.model.pulses, []
        assert self.seen == pulses, f"write to {offset:#05x}: pulses {self.seen}, expected {pulses}"
        self.seen = []
        return expected

    async def response(self, channel):
        dut = self.dut
        ready_port = getattr(dut, "s_axil_" + channel + "ready")
        for _ in range(TIMEOUT):
            ready = self.ready_now()
            ready_port.value = ready
            sample = await self.tick()
            if sample[channel + "valid"] and ready:
                ready_port.value = 0
                return sample
        raise AssertionError(f"no {channel.upper()} response in {TIMEOUT} cycles")

    async def read(self, offset, check=True):
        dut = self.dut
        dut.s_axil_araddr.value = offset
        dut.s_axil_arprot.value = self.rng.getrandbits(3)
        dut.s_axil_arvalid.value = 1
        for _ in range(TIMEOUT):
            sample = await self.tick()
            if sample["arready"]:
                dut.s_axil_arvalid.value = 0
                self.read_cycle = self.cycle - 1
                break
        else:
            raise AssertionError(f"read of {offset:#05x} not accepted in {TIMEOUT} cycles")
        expected, expected_response = self.model.read(offset)
        response = await self.response("r")
        data, resp = response["rdata"], response["rresp"]
        if check:
            assert resp == expected_response, f"read of {offset:#05x}: RRESP {resp}, expected {expected_response}"
            if expected is not None:
                assert data == expected, f"read of {offset:#05x}: {data:#010x}, expected {expected:#010x}"
        return data, resp

    def check_quiet_pulses(self):
        assert not self.seen, f"control pulses without a write: {self.seen}"

    async def check_irq(self):
        sample = await self.tick()
        assert sample["irq"] == self.model.irq(), \
            f"irq {sample['irq']}, expected {self.model.irq()} (status {self.model.int_status:#04x})"

    async def check_ports(self):
        """Register values that leave the block on their own ports."""
        dut = self.dut
        stored = self.model.stored
        await ReadOnly()
        expected = {
            "csr_lookup_en": stored[regs.CTRL] & 1,
            "csr_ring_en": stored[regs.CTRL] >> 1 & 1,
            "csr_cmd_base": stored[regs.CMD_BASE_HI] << 32 | stored[regs.CMD_BASE_LO],
            "csr_cmd_size": stored[regs.CMD_SIZE],
            "csr_cmd_prod": stored[regs.CMD_PROD],
            "csr_cpl_base": stored[regs.CPL_BASE_HI] << 32 | stored[regs.CPL_BASE_LO],
            "csr_cpl_size": stored[regs.CPL_SIZE],
            "csr_cpl_cons": stored[regs.CPL_CONS],
            "csr_w_ipv4": stored[regs.SHAPE] & 0x1F,
            "csr_w_ipv6": stored[regs.SHAPE] >> 8 & 0x1F,
            "csr_bubble_limit": stored[regs.BUBBLE],
            "csr_scrub_interval": stored[regs.SCRUB],
            "csr_discard_lo": stored[regs.URPF_DISCARD_LO],
            "csr_discard_hi": stored[regs.URPF_DISCARD_HI],
            "csr_ecmp_enable": stored[regs.ECMP_WINDOW] & 1,
            "csr_ecmp_base": stored[regs.ECMP_WINDOW] >> 12 & 0xFF,
            "csr_ecmp_seed": stored[regs.ECMP_SEED],
        }
        for port, value in expected.items():
            got = int(getattr(dut, port).value)
            assert got == value, f"{port} is {got:#x}, expected {value:#x}"
        await RisingEdge(dut.clk)
        self.cycle += 1

    async def timed_write(self, offset, data, strobes, address_delay, data_delay):
        """A write whose address and data arrive after the given delays. The register ports must hold their old
        values up to the edge that accepts the write and show the new ones right after it."""
        dut = self.dut
        model = self.model
        dut.s_axil_awaddr.value = offset
        dut.s_axil_awprot.value = self.rng.getrandbits(3)
        dut.s_axil_wdata.value = data
        dut.s_axil_wstrb.value = strobes
        before = register_ports(model)
        for cycle in range(TIMEOUT):
            dut.s_axil_awvalid.value = int(cycle >= address_delay)
            dut.s_axil_wvalid.value = int(cycle >= data_delay)
            sample = await self.tick()
            now = {name: sample[name] for name in REGISTER_PORTS}
            assert now == before, f"register ports {now} changed before the write to {offset:#05x}, " \
                f"expected {before}"
            if sample["awready"]:
                assert sample["wready"]
                break
        else:
            raise AssertionError(f"write to {offset:#05x} not accepted in {TIMEOUT} cycles")
        expected = model.write(offset, data, strobes)
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_bready.value = 1
        sample = await self.tick()
        dut.s_axil_bready.value = 0
        assert sample["bvalid"] and sample["bresp"] == expected
        now = {name: sample[name] for name in REGISTER_PORTS}
        assert now == register_ports(model), \
            f"register ports {now} after the edge accepting {offset:#05x}, expected {register_ports(model)}"
        await self.idle(1)
        self.check_quiet_pulses()
        return expected

    async def read_counter(self, index):
        await self.read(regs.COUNTER_BASE + 8 * index)
        await self.read(regs.COUNTER_BASE + 8 * index + 4)

    async def read_counters(self):
        for index in range(regs.COUNTERS):
            await self.read_counter(index)

    def offer_write(self, offset, data, read_offset, read):
        """Offer a write of all four bytes with both responses ready, and a read of read_offset beside it when
        read is set."""
        dut = self.dut
        dut.s_axil_awaddr.value = offset
        dut.s_axil_wdata.value = data
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1
        dut.s_axil_araddr.value = read_offset
        dut.s_axil_arvalid.value = int(read)

    async def read_all(self):
        for offset in sorted(regs.STORED) + sorted(regs.READ_ONLY) + [regs.CMD_CONS, regs.INT_STATUS,
                                                                       regs.UELOG_PENDING]:
            await self.read(offset)


async def start(dut, seed):
    bench = CsrBench(dut, seed * 7919 + cocotb.RANDOM_SEED)
    bench.drive_idle_axi()
    # a falling reset edge before the first clock edge, so registers that start from random values are
    # reset at once, as the asynchronous reset does in silicon
    dut.rst_n.value = 1
    await Timer(CLOCK_PS // 10, unit="ps")
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    await RisingEdge(dut.clk)
    await bench.reset()
    bench.model.inputs.init_done = 1
    return bench


def legal_value(rng, offset):
    """Random data for a read/write register that its own range check accepts."""
    if offset == regs.SHAPE:
        return rng.randint(8, 24) | rng.randint(8, 24) << 8
    if offset in regs.RANGES:
        low, high = regs.RANGES[offset]
        return rng.randint(low, high)
    if offset == regs.CTRL:
        return rng.getrandbits(2)
    return rng.getrandbits(32) & regs.STORED[offset][1]


def random_strobes(rng):
    # strobe 12 is driven too, and must not count: scrub passes come from their own port
    return rng.getrandbits(regs.COUNTERS) & ~(1 << regs.CNT_CORRECTED | 1 << regs.CNT_UNCORRECTABLE)


async def count_own_strobes(bench, index):
    """A random pattern of one counter's strobe adds to that counter alone."""
    rng = bench.rng
    model = bench.model
    pattern = [True] + [rng.random() < 0.5 for _ in range(rng.randint(20, 60))]
    before = list(model.counters)
    strobes = iter(pattern)
    bench.count_source = lambda: (1 << index) if next(strobes, False) else 0
    await bench.idle(len(pattern) + 1)
    bench.count_source = None
    await bench.idle(2)
    expected = [value + (sum(pattern) if counter == index else 0) for counter, value in enumerate(before)]
    assert model.counters == expected, f"counter {index}: model holds {model.counters}, expected {expected}"
    await bench.read_counters()


async def wrap_counter(bench, index):
    """The top of 64 bits wraps to zero."""
    bench.set_counter(index, (1 << 64) - 3)
    bench.model.counters[index] = (1 << 64) - 3
    bench.count_source = lambda: 1 << index
    await bench.idle(5)
    bench.count_source = None
    await bench.idle(2)
    assert bench.model.counters[index] == 2
    await bench.read_counter(index)


async def carry_into_high(bench, index):
    """A carry into HI while strobing every cycle; LO and HI of one read pair form one value."""
    rng = bench.rng
    start_value = (rng.getrandbits(31) << 32) | (0xFFFFFFFF - rng.randint(8, 40))
    bench.set_counter(index, start_value)
    bench.model.counters[index] = start_value
    bench.count_source = lambda: 1 << index
    if index == regs.CNT_SCRUB_PASSES:
        bench.pass_source = lambda: (1 << regs.RAMS) - 1
    for _ in range(4):
        low, _ = await bench.read(regs.COUNTER_BASE + 8 * index)
        await bench.idle(rng.randint(0, 30))
        high, _ = await bench.read(regs.COUNTER_BASE + 8 * index + 4)
        assert (high << 32 | low) <= bench.model.counters[index]
    bench.count_source = None
    bench.pass_source = None
    await bench.idle(2)


async def set_random_counters(bench):
    values = {}
    for index in range(regs.COUNTERS):
        values[index] = bench.rng.getrandbits(64)
        bench.set_counter(index, values[index])
        bench.model.counters[index] = values[index]
    await bench.idle(1)
    return values


@cocotb.test()
async def reset_values_and_access(dut):
    """Reset value of every register, read-back of every stored bit, byte strobes, read-only writes."""
    bench = await start(dut, 1)
    rng = bench.rng
    await bench.read_all()
    await bench.read_counters()
    for ram in range(regs.RAMS):
        await bench.read(regs.UELOG_BASE + 4 * ram)
    await bench.check_ports()

    # every stored bit both ways, reserved bits written as ones
    for offset in sorted(regs.STORED):
        if offset in (regs.SHAPE, regs.CTRL) or offset in regs.RANGES:
            continue
        await bench.write(offset, 0xFFFFFFFF, expect=OKAY)
        await bench.read(offset)
        await bench.write(offset, 0, expect=OKAY)
        await bench.read(offset)
    for _ in range(3):
        # CTRL goes last, because LOOKUP_EN refuses SHAPE
        await bench.write(regs.CTRL, 0, expect=OKAY)
        for offset in sorted(regs.STORED, key=lambda offset: offset == regs.CTRL):
            await bench.write(offset, legal_value(rng, offset), expect=OKAY)
        await bench.check_ports()
        await bench.read_all()

    # byte strobes select bytes
    for offset in (regs.CMD_BASE_HI, regs.CPL_BASE_LO, regs.SCRUB, regs.INT_COALESCE, regs.CMD_PROD,
                   regs.URPF_DISCARD_LO, regs.URPF_DISCARD_HI, regs.ECMP_WINDOW, regs.ECMP_SEED):
        for strobes in (0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x0):
            await bench.write(offset, rng.getrandbits(32), strobes)
            await bench.read(offset)
    await bench.check_ports()

    # side inputs seen in STATUS, HALT_INFO, CMD_CONS and CPL_PROD
    inputs = bench.model.inputs
    for _ in range(6):
        for name in ("init_done", "pipe_empty", "halted", "reset_done", "ring_idle"):
            setattr(inputs, name, rng.getrandbits(1))
        inputs.halt_code, inputs.halt_opcode = rng.getrandbits(8), rng.getrandbits(8)
        inputs.cmd_cons, inputs.cpl_prod = rng.getrandbits(20), rng.getrandbits(20)
        await bench.idle(2)
        for offset in (regs.STATUS, regs.HALT_INFO, regs.CMD_CONS, regs.CPL_PROD):
            await bench.read(offset)

    # writes to read-only registers are ignored with OKAY
    for offset in sorted(regs.READ_ONLY) + regs.counter_offsets()[:4] + regs.uelog_offsets()[:2]:
        await bench.write(offset, rng.getrandbits(32), expect=OKAY)
        await bench.read(offset)


@cocotb.test()
async def shape_refusals(dut):
    """SHAPE with lookups on, with the pipeline busy, or with a width outside 8 to 24."""
    bench = await start(dut, 2)
    inputs = bench.model.inputs
    await bench.write(regs.INT_ENABLE, 1 << regs.INT_SHAPE_REFUSED, expect=OKAY)

    async def refused(data, strobes=0xF):
        await bench.write(regs.SHAPE, data, strobes, expect=SLVERR)
        await bench.read(regs.SHAPE)
        await bench.check_ports()
        await bench.read(regs.INT_STATUS)
        assert bench.model.int_status >> regs.INT_SHAPE_REFUSED & 1
        await bench.check_irq()
        await bench.write(regs.INT_STATUS, 1 << regs.INT_SHAPE_REFUSED, expect=OKAY)
        await bench.read(regs.INT_STATUS)
        await bench.check_irq()

    await bench.write(regs.SHAPE, 12 | 20 << 8, expect=OKAY)
    await bench.write(regs.CTRL, 1 << regs.CTRL_LOOKUP_EN, expect=OKAY)
    await refused(10 | 10 << 8)
    await bench.write(regs.CTRL, 0, expect=OKAY)
    inputs.pipe_empty = 0
    await refused(10 | 10 << 8)
    inputs.pipe_empty = 1
    for ipv4, ipv6 in ((7, 16), (25, 16), (16, 7), (16, 25), (0, 0), (31, 8), (8, 31)):
        await refused(ipv4 | ipv6 << 8)
    await refused(7, 0x1)
    await refused(25 << 8, 0x2)
    await bench.read(regs.INT_STATUS)

    # accepted at both ends of the range, and one byte at a time
    for ipv4, ipv6 in ((8, 24), (24, 8), (16, 23)):
        await bench.write(regs.SHAPE, ipv4 | ipv6 << 8, expect=OKAY)
        await bench.read(regs.SHAPE)
    await bench.write(regs.SHAPE, 9, 0x1, expect=OKAY)
    await bench.write(regs.SHAPE, 21 << 8, 0x2, expect=OKAY)
    await bench.read(regs.SHAPE)
    await bench.check_ports()
    await bench.read(regs.INT_STATUS)
    assert bench.model.int_status == 0


@cocotb.test()
async def range_refusals(dut):
    """BUBBLE, CMD_SIZE and CPL_SIZE refuse values outside their ranges with SLVERR and no cause."""
    bench = await start(dut, 3)
    await bench.write(regs.INT_ENABLE, 0xFF, expect=OKAY)
    cases = {
        regs.BUBBLE: ((0,), (1, 63, 17)),
        regs.CMD_SIZE: ((0, 3, 21, 31), (4, 20, 11)),
        regs.CPL_SIZE: ((0, 1, 21, 31), (2, 20, 9)),
    }
    for offset, (bad, good) in cases.items():
        for value in good:
            await bench.write(offset, value, expect=OKAY)
            await bench.read(offset)
        for value in bad:
            await bench.write(offset, value, expect=SLVERR)
            await bench.read(offset)
        await bench.check_ports()
    await bench.read(regs.INT_STATUS)
    assert bench.model.int_status == 0
    await bench.check_irq()


@cocotb.test()
async def control_pulses_and_consumer(dut):
    """CTRL pulses read 0, CMD_PROD rings the doorbell, CMD_CONS only while halted or the ring is off."""
    bench = await start(dut, 4)
    rng = bench.rng
    inputs = bench.model.inputs
    for value in range(16):
        await bench.write(regs.CTRL, value, expect=OKAY)
        await bench.read(regs.CTRL)
        await bench.check_ports()
    await bench.write(regs.CTRL, 0xC, 0x2, expect=OKAY)
    await bench.read(regs.CTRL)
    for _ in range(4):
        await bench.write(regs.CMD_PROD, rng.getrandbits(20), expect=OKAY)
        await bench.read(regs.CMD_PROD)
        await bench.check_ports()

    inputs.cmd_cons = 0x12345
    await bench.write(regs.CTRL, 1 << regs.CTRL_RING_EN, expect=OKAY)
    await bench.write(regs.CMD_CONS, 0x00077, expect=SLVERR)
    await bench.read(regs.CMD_CONS)
    inputs.halted = 1
    await bench.write(regs.CMD_CONS, 0x00077, expect=OKAY)
    await bench.write(regs.CMD_CONS, 0xABCDE, 0x1, expect=OKAY)
    inputs.halted = 0
    await bench.write(regs.CMD_CONS, 0x00011, expect=SLVERR)
    await bench.write(regs.CTRL, 1 << regs.CTRL_LOOKUP_EN, expect=OKAY)
    await bench.write(regs.CMD_CONS, 0x00011, expect=OKAY)
    await bench.write(regs.CMD_CONS, 0xFFFFFFFF, expect=OKAY)
    await bench.read(regs.CMD_CONS)


@cocotb.test()
async def interrupt_causes(dut):
    """Every cause is set by its event, held until written 1, and drives irq only when enabled."""
    bench = await start(dut, 5)
    rng = bench.rng

    async def raise_all():
        bench.next_events = {"halt": 1, "cpl_write_error": 1, "reset_done": 1,
                             "errors": [error_event(rng, 2, regs.KIND_CORRECTED),
                                        error_event(rng, 9, regs.KIND_UNCORRECTABLE, addr=0x155)]}
        await bench.idle(2)
        for _ in range(17):
            bench.next_events = {"errors": [error_event(rng, 4, regs.KIND_FORMAT)]}
            await bench.idle(1)
        bench.next_events = {"completion": 1}
        bench.model.completion()
        await bench.idle(2)
        await bench.write(regs.SHAPE, 3, expect=SLVERR)

    await raise_all()
    await bench.read(regs.INT_STATUS)
    assert bench.model.int_status == 0xFF, "not every cause was raised"
    await bench.check_irq()
    for enable in (0x01, 0x80, 0x24, 0x00, 0xFF):
        await bench.write(regs.INT_ENABLE, enable, expect=OKAY)
        await bench.check_irq()

    # writing 0, or with byte 0 unstrobed, clears nothing; each 1 clears its cause
    await bench.write(regs.INT_STATUS, 0x00, expect=OKAY)
    await bench.write(regs.INT_STATUS, 0xFF, 0xE, expect=OKAY)
    await bench.read(regs.INT_STATUS)
    for cause in rng.sample(range(8), 8):
        await bench.write(regs.INT_ENABLE, 1 << cause, expect=OKAY)
        await bench.check_irq()
        await bench.write(regs.INT_STATUS, 1 << cause, expect=OKAY)
        await bench.read(regs.INT_STATUS)
        await bench.check_irq()
    assert bench.model.int_status == 0
    await bench.write(regs.INT_ENABLE, 0xFF, expect=OKAY)
    await bench.check_irq()
    await raise_all()
    await bench.check_irq()
    await bench.write(regs.INT_STATUS, 0xA5, expect=OKAY)
    await bench.read(regs.INT_STATUS)
    await bench.check_irq()


@cocotb.test()
async def completion_coalescing(dut):
    """COMPLETION after COUNT completions (0 acts as 1), or TIMER cycles after the first one unsignalled."""
    bench = await start(dut, 6)
    await bench.write(regs.INT_ENABLE, 1 << regs.INT_COMPLETION, expect=OKAY)

    async def completions(count, gap=2):
        for _ in range(count):
            bench.next_events = {"completion": 1}
            bench.model.completion()
            await bench.idle(gap)

    async def clear():
        await bench.write(regs.INT_STATUS, 1 << regs.INT_COMPLETION, expect=OKAY)
        await bench.check_irq()

    # by count
    for count in (1, 3, 0, 5):
        await bench.write(regs.INT_COALESCE, count, expect=OKAY)
        for _ in range(2):
            await completions(max(count, 1) - 1)
            await bench.read(regs.INT_STATUS)
            await bench.check_irq()
            await bench.idle(40)
            await bench.read(regs.INT_STATUS)
            await completions(1)
            await bench.read(regs.INT_STATUS)
            await bench.check_irq()
            await clear()

    # by timer: the cause is set TIMER edges after the edge that took the completion
    async def first_irq(limit):
        for waited in range(limit):
            sample = await bench.tick()
            if sample["irq"]:
                return waited
        return None

    for timer, spacing in ((20, None), (50, 7), (3, None)):
        await bench.write(regs.INT_COALESCE, 100 | timer << 16, expect=OKAY)
        bench.next_events = {"completion": 1}
        bench.model.completion()
        sample = await bench.tick()
        waited = 1
        later = 0
        while spacing and later < 3:
            for _ in range(spacing - 1):
                sample = await bench.tick()
                assert not sample["irq"]
            bench.next_events = {"completion": 1}
            bench.model.completion()
            await bench.tick()
            waited += spacing
            later += 1
        rise = await first_irq(timer + 8)
        assert rise is not None, f"timer {timer}: no COMPLETION cause"
        elapsed = waited + rise
        dut._log.info("timer %d: irq seen %d cycles after the first completion", timer, elapsed)
        assert elapsed == timer + 1, f"timer {timer}: irq seen {elapsed} cycles after the completion"
        bench.model.timer_fired()
        await clear()
        # nothing pending, so no second interrupt
        await bench.idle(timer + 10)
        await bench.read(regs.INT_STATUS)
        await bench.check_irq()

    # the count wins before the timer; both reset together
    await bench.write(regs.INT_COALESCE, 2 | 60 << 16, expect=OKAY)
    await completions(2, gap=3)
    await bench.read(regs.INT_STATUS)
    await clear()
    await bench.idle(100)
    await bench.read(regs.INT_STATUS)
    await bench.check_irq()

    # timer 0 is off
    await bench.write(regs.INT_COALESCE, 4, expect=OKAY)
    await completions(3)
    await bench.idle(300)
    await bench.read(regs.INT_STATUS)
    await bench.check_irq()


@cocotb.test()
async def counters(dut):
    """64-bit counters from their strobes; reading LO captures HI for the next read of HI."""
    bench = await start(dut, 7)
    rng = bench.rng
    bench.count_source = lambda: random_strobes(rng)
    bench.pass_source = lambda: rng.getrandbits(regs.RAMS) if rng.random() < 0.3 else 0
    await bench.idle(300)
    bench.count_source = None
    bench.pass_source = lambda: (1 << regs.RAMS) - 1
    await bench.idle(3)
    bench.pass_source = None
    for _ in range(30):
        bench.next_events = {"errors": [error_event(rng, ram, rng.choice((regs.KIND_CORRECTED,
                                                                            regs.KIND_UNCORRECTABLE)))
                                        for ram in rng.sample(range(regs.RAMS), rng.randint(1, 3))]}
        await bench.idle(1)
    await bench.idle(2)
    await bench.read_counters()
    for index in (regs.CNT_CORRECTED, regs.CNT_UNCORRECTABLE, regs.CNT_SCRUB_PASSES):
        assert bench.model.counters[index] > 0

    # carry into HI while strobing
    for index in range(regs.COUNTERS):
        if (COUNT_MASK | 1 << regs.CNT_SCRUB_PASSES) >> index & 1:
            await carry_into_high(bench, index)

    # HI wraps into zero at the top
    bench.set_counter(0, (1 << 64) - 3)
    bench.model.counters[0] = (1 << 64) - 3
    bench.count_source = lambda: 1
    await bench.idle(5)
    bench.count_source = None
    bench.model.counters[0] &= (1 << 64) - 1
    await bench.read_counter(0)


async def read_pair_near_carry(bench, index, carried, delay):
    """Set every counter to the top of its low half, report one event of each counter in carried in one cycle,
    and read counter index as LO then HI, LO accepted delay cycles after the event. Returns the value that
    counter index was set to and the 64-bit value of the pair."""
    rng = bench.rng
    for counter in range(regs.COUNTERS):
        value = rng.getrandbits(32) << 32 | 0xFFFFFFFF
        bench.set_counter(counter, value)
        bench.model.counters[counter] = value
    start_value = bench.model.counters[index]

    # one event of each carried counter, all in the next cycle
    strobes = iter([sum(1 << counter for counter in carried if COUNT_MASK >> counter & 1)])
    passes = iter([1 if regs.CNT_SCRUB_PASSES in carried else 0])
    bench.count_source = lambda: next(strobes, 0)
    bench.pass_source = lambda: next(passes, 0)
    kinds = ((regs.CNT_CORRECTED, regs.KIND_CORRECTED), (regs.CNT_UNCORRECTABLE, regs.KIND_UNCORRECTABLE))
    bench.next_events = {"errors": [error_event(rng, ram, kind) for ram, (counter, kind) in enumerate(kinds)
                                    if counter in carried]}
    event_cycle = bench.cycle

    await bench.idle(delay)
    low, _ = await bench.read(regs.COUNTER_BASE + 8 * index)
    assert bench.read_cycle == event_cycle + delay, \
        f"LO of counter {index} accepted {bench.read_cycle - event_cycle} cycles after the event, not {delay}"
    high, _ = await bench.read(regs.COUNTER_BASE + 8 * index + 4)
    bench.count_source = None
    bench.pass_source = None
    await bench.idle(3)
    return start_value, high << 32 | low


@cocotb.test()
async def counter_pairs_at_carry(dut):
    """LO accepted in each cycle around a carry out of its low half, for every counter: the pair is the value
    from two cycles after the event, whether the counter itself or every other counter carries."""
    bench = await start(dut, 20)
    await bench.idle(2)
    for index in range(regs.COUNTERS):
        others = set(range(regs.COUNTERS)) - {index}
        for delay in range(5):
            for carried, step in (({index}, 1), (others, 0)):
                start_value, pair = await read_pair_near_carry(bench, index, carried, delay)
                expected = start_value + step if delay >= 2 else start_value
                assert pair == expected, \
                    f"counter {index}, LO read {delay} cycles after the event of counters {sorted(carried)}: " \
                    f"{pair:#018x}, expected {expected:#018x}"


@cocotb.test()
async def urpf_counters(dut):
    """Counters 13 to 16 count their own strobes only, wrap at 64 bits, and a read of LO latches their HI."""
    bench = await start(dut, 16)
    rng = bench.rng
    urpf = (regs.CNT_URPF_CHECKED, regs.CNT_URPF_FAILS, regs.CNT_URPF_UNKNOWN, regs.CNT_STALL_SECOND_SLOT)

    # one strobe at a time, in a random pattern
    for index in urpf:
        await count_own_strobes(bench, index)

    # all four together, with the other strobes
    bench.count_source = lambda: random_strobes(rng)
    await bench.idle(100)
    bench.count_source = None
    await bench.idle(2)
    await bench.read_counters()

    for index in urpf:
        await wrap_counter(bench, index)

    # HI reads the high half latched by the last read of a LO, whichever HI is read
    values = await set_random_counters(bench)
    for _ in range(40):
        index = rng.choice(list(urpf) + [rng.randrange(regs.COUNTERS)])
        await bench.read(regs.COUNTER_BASE + 8 * index)
        if rng.random() < 0.3:
            await bench.read(regs.COUNTER_BASE + 8 * rng.randrange(regs.COUNTERS) + 4)
        await bench.idle(rng.randint(0, 3))
        high, _ = await bench.read(regs.COUNTER_BASE + 8 * rng.randrange(regs.COUNTERS) + 4)
        assert high == values[index] >> 32, f"HI after LO of counter {index}: {high:#x}"


@cocotb.test()
async def discard_range(dut):
    """URPF_DISCARD_LO and HI hold 20 bits, start empty, and reach their ports at the edge that accepts a write."""
    bench = await start(dut, 15)
    rng = bench.rng
    await bench.read(regs.URPF_DISCARD_LO)
    await bench.read(regs.URPF_DISCARD_HI)
    await bench.check_ports()

    timed_write = bench.timed_write

    cases = [
        (regs.URPF_DISCARD_LO, 0x00000, 0xF), (regs.URPF_DISCARD_HI, 0xFFFFF, 0xF),
        (regs.URPF_DISCARD_LO, 0xFFFFFFFF, 0xF), (regs.URPF_DISCARD_HI, 0, 0xF),
        (regs.URPF_DISCARD_LO, 0x12345, 0x0), (regs.URPF_DISCARD_LO, 0xABCDEF01, 0x4),
        (regs.URPF_DISCARD_HI, 0xFFFFFFFF, 0x8), (regs.URPF_DISCARD_HI, 0x5A5A5, 0x3),
    ]
    cases += [(rng.choice((regs.URPF_DISCARD_LO, regs.URPF_DISCARD_HI)), rng.getrandbits(32),
               0xF if rng.random() < 0.5 else rng.getrandbits(4)) for _ in range(30)]
    # neighbours leave the range alone
    cases += [(regs.INT_COALESCE, 0x00050003, 0xF), (0x06C, 0xFFFFFFFF, 0xF), (0x078, 0xFFFFFFFF, 0xF),
              (0x07C, 0, 0xF)]
    rng.shuffle(cases)
    for offset, data, strobes in cases:
        response = await timed_write(offset, data, strobes, rng.choice((0, 0, 1, 2)), rng.choice((0, 0, 1, 2)))
        assert response == (OKAY if regs.mapped(offset) else SLVERR)
        await bench.read(regs.URPF_DISCARD_LO)
        await bench.read(regs.URPF_DISCARD_HI)
    await bench.check_ports()

    # back to back, each write seen on the ports from its own edge
    for _ in range(10):
        offset = rng.choice((regs.URPF_DISCARD_LO, regs.URPF_DISCARD_HI))
        await timed_write(offset, rng.getrandbits(20), 0xF, 0, 0)
    await bench.read(regs.URPF_DISCARD_LO)
    await bench.read(regs.URPF_DISCARD_HI)


@cocotb.test()
async def error_log(dut):
    """Entries, suppression of a repeated corrected address, pop, overflow, and the UELOG per RAM."""
    bench = await start(dut, 8)
    rng = bench.rng

    async def log_event(event):
        bench.next_events = {"errors": [event]}
        await bench.idle(2)

    async def check_log():
        await bench.read(regs.ERRLOG_STATUS)
        await bench.read(regs.ERRLOG_DATA0)
        data1, _ = await bench.read(regs.ERRLOG_DATA1)
        if not bench.model.log:
            assert not data1 >> 31, "DATA1 valid with the log empty"

    await check_log()
    first = error_event(rng, 3, regs.KIND_CORRECTED, addr=0x00ABC)
    await log_event(first)
    await check_log()
    await log_event(dict(first, syndrome=first["syndrome"] ^ 1))
    await check_log()
    await log_event(error_event(rng, 3, regs.KIND_UNCORRECTABLE, addr=0x00ABC))
    await log_event(error_event(rng, 4, regs.KIND_CORRECTED, addr=0x00ABC))
    await log_event(error_event(rng, 5, regs.KIND_FORMAT))
    await log_event(error_event(rng, 6, regs.KIND_MAP_FAULT))
    await check_log()
    assert len(bench.model.log) == 5

    # pop to empty; a popped corrected address is logged again
    while bench.model.log:
        await bench.write(regs.ERRLOG_POP, 1, expect=OKAY)
        await check_log()
    await bench.write(regs.ERRLOG_POP, 1, expect=OKAY)
    await bench.write(regs.ERRLOG_POP, 0, expect=OKAY)
    await check_log()
    await log_event(first)
    await check_log()

    # fill, overflow and saturate
    for _ in range(regs.LOG_DEPTH + 5):
        await log_event(error_event(rng, rng.randrange(regs.RAMS), rng.choice((0, 2, 3))))
    await check_log()
    assert len(bench.model.log) == regs.LOG_DEPTH and bench.model.overflow > 0, "the fill did not overflow"
    await bench.read(regs.INT_STATUS)
    repeated = dict(bench.model.log[3])
    if repeated["kind"] == regs.KIND_CORRECTED:
        await log_event(repeated)
        await check_log()
    # each RAM stages one event while the FIFO is full, so this many are sure to saturate the count
    for _ in range(regs.OVERFLOW_MAX + 2 * regs.RAMS):
        bench.next_events = {"errors": [error_event(rng, rng.randrange(regs.RAMS), regs.KIND_FORMAT)]}
        await bench.idle(1)
    await check_log()
    assert bench.model.overflow == regs.OVERFLOW_MAX
    for _ in range(3):
        await bench.write(regs.ERRLOG_POP, 1, expect=OKAY)
        await check_log()

    # the first uncorrectable address per RAM is held until its pending bit is cleared
    for ram in range(regs.RAMS):
        await log_event(error_event(rng, ram, regs.KIND_UNCORRECTABLE))
        await log_event(error_event(rng, ram, regs.KIND_UNCORRECTABLE))
    await bench.read(regs.UELOG_PENDING)
    for ram in range(regs.RAMS):
        await bench.read(regs.UELOG_BASE + 4 * ram)
    for mask, strobes in ((0x005, 0xF), (0x700, 0x1), (0x700, 0x2), (0x0F0, 0xF), (0x1800, 0x1), (0x1800, 0x2),
                          ((1 << regs.RAMS) - 1, 0xF)):
        await bench.write(regs.UELOG_PENDING, mask, strobes, expect=OKAY)
        await bench.read(regs.UELOG_PENDING)
        ram = rng.randrange(regs.RAMS)
        await log_event(error_event(rng, ram, regs.KIND_UNCORRECTABLE))
        await bench.read(regs.UELOG_PENDING)
        await bench.read(regs.UELOG_BASE + 4 * ram)
    await check_log()
    await bench.read(regs.INT_STATUS)


@cocotb.test()
async def error_log_same_cycle(dut):
    """Errors of several RAMs in one cycle each get an entry while the log has room."""
    bench = await start(dut, 9)
    rng = bench.rng
    for rams in ((1, 2), (0, 8, 10), (3, 4, 5, 6), (9, 10, 11, 12), (0, 12), (11, 12)):
        bench.next_events = {"errors": [error_event(rng, ram, regs.KIND_CORRECTED) for ram in rams]}
        await bench.idle(2)
        await bench.read(regs.ERRLOG_STATUS)
        while bench.model.log:
            await bench.read(regs.ERRLOG_DATA0)
            await bench.read(regs.ERRLOG_DATA1)
            await bench.write(regs.ERRLOG_POP, 1, expect=OKAY)
    await bench.read(regs.INT_STATUS)


@cocotb.test()
async def pop_then_read(dut):
    """A read taken with an ERRLOG_POP write sees the head before the pop; one offered later waits for the pop."""
    bench = await start(dut, 13)
    rng = bench.rng
    model = bench.model
    for ram in (2, 5, 7, 9):
        bench.next_events = {"errors": [error_event(rng, ram, regs.KIND_FORMAT)]}
        await bench.idle(2)
    await bench.read(regs.ERRLOG_STATUS)
    assert len(model.log) == 4

    for together in (True, False, True, False):
        bench.offer_write(regs.ERRLOG_POP, 1, regs.ERRLOG_DATA0 if together else regs.ERRLOG_STATUS, together)
        sample = await bench.tick()
        assert sample["awready"] and sample["wready"], "ERRLOG_POP write not taken at once"
        head_before = model.data0(model.log[0])
        model.write(regs.ERRLOG_POP, 1)
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        if together:
            assert sample["arready"], "read offered with the write not taken"
            dut.s_axil_arvalid.value = 0
            sample = await bench.tick()
            assert sample["bvalid"] and sample["bresp"] == OKAY
            assert sample["rvalid"] and sample["rdata"] == head_before, \
                f"read taken with the pop: {sample['rdata']:#010x}, expected the old head {head_before:#010x}"
        else:
            dut.s_axil_arvalid.value = 1
            sample = await bench.tick()
            assert sample["bvalid"] and sample["bresp"] == OKAY
            assert not sample["arready"], "read taken in the cycle the pop acts"
            sample = await bench.tick()
            assert sample["arready"], "read not taken after the pop"
            dut.s_axil_arvalid.value = 0
            sample = await bench.tick()
            expected = len(model.log) | model.overflow << 16
            assert sample["rvalid"] and sample["rdata"] == expected, \
                f"ERRLOG_STATUS after the pop: {sample['rdata']:#010x}, expected {expected:#010x}"
        bench.drive_idle_axi()
        await bench.idle(2)
        await bench.read(regs.ERRLOG_DATA0)
        await bench.read(regs.ERRLOG_DATA1)
    assert not model.log
    await bench.read(regs.ERRLOG_STATUS)


@cocotb.test()
async def cons_then_read(dut):
    """A read offered after a CMD_CONS write waits until the write has left for the update engine."""
    bench = await start(dut, 14)
    model = bench.model
    await bench.idle(1)
    for data in (0x00077, 0xABCDE, 0x00000):
        bench.offer_write(regs.CMD_CONS, data, regs.CMD_CONS, False)
        sample = await bench.tick()
        assert sample["awready"] and sample["wready"], "CMD_CONS write not taken at once"
        assert model.write(regs.CMD_CONS, data) == OKAY
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_arvalid.value = 1
        sample = await bench.tick()
        assert sample["bvalid"] and sample["bresp"] == OKAY
        assert bench.seen == model.pulses == [("cmd_cons_wr", data)], f"pulses {bench.seen}, expected {model.pulses}"
        bench.seen, model.pulses = [], []
        assert not sample["arready"], "read taken while the CMD_CONS write is still on its way"
        # the update engine takes the index at this edge
        model.inputs.cmd_cons = data
        sample = await bench.tick()
        assert sample["arready"], "read not taken after the CMD_CONS write"
        dut.s_axil_arvalid.value = 0
        sample = await bench.tick()
        assert sample["rvalid"] and sample["rdata"] == data, \
            f"CMD_CONS after the write: {sample['rdata']:#x}, expected {data:#x}"
        bench.drive_idle_axi()
        await bench.idle(2)
        await bench.read(regs.CMD_CONS)


@cocotb.test()
async def unmapped_addresses(dut):
    """Unmapped offsets read 0 with SLVERR; writes to them change nothing and get SLVERR."""
    bench = await start(dut, 10)
    rng = bench.rng
    holes = [0x038, 0x03C, 0x054, 0x05C, 0x06C, 0x08C, 0x0FC, 0x100 + 8 * regs.COUNTERS,
             0x104 + 8 * regs.COUNTERS, 0x1FC, 0x210, 0x21C,
             0x224, 0x23C, 0x240 + 4 * regs.RAMS, 0x300, 0x7FC, 0xFFC]
    holes += [offset for offset in rng.sample(range(0, 0x1000, 4), 60) if not regs.mapped(offset)]
    for offset in holes:
        await bench.read(offset)
        await bench.write(offset, rng.getrandbits(32), rng.getrandbits(4), expect=SLVERR)
    await bench.read_all()
    await bench.check_ports()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with responses pending and requests offered, then an access in the first cycle after it."""
    bench = await start(dut, 11)
    rng = bench.rng
    dut_ = bench.dut
    for round_ in range(3):
        for offset in sorted(regs.STORED):
            await bench.write(offset, legal_value(rng, offset))
        bench.next_events = {"halt": 1, "errors": [error_event(rng, 7, regs.KIND_UNCORRECTABLE)]}
        await bench.idle(2)

        # leave a write response and a read response waiting, then reset in the middle of a cycle
        bench.slow_responses = False
        dut_.s_axil_awaddr.value = regs.SCRUB
        dut_.s_axil_wdata.value = 0x1234
        dut_.s_axil_wstrb.value = 0xF
        dut_.s_axil_awvalid.value = 1
        dut_.s_axil_wvalid.value = 1
        dut_.s_axil_araddr.value = regs.ID
        dut_.s_axil_arvalid.value = 1
        await bench.tick()
        bench.drive_idle_axi()
        await bench.tick()
        await Timer(CLOCK_PS // 4, unit="ps")
        dut_.rst_n.value = 0
        await ReadOnly()
        assert int(dut_.s_axil_bvalid.value) == 0 and int(dut_.s_axil_rvalid.value) == 0, \
            "responses still valid after the reset was asserted"
        assert int(dut_.irq.value) == 0
        await RisingEdge(dut_.clk)
        await bench.reset(cycles=2 + round_)
        bench.model.inputs.init_done = 1

        # first cycle after reset: an access must work and see reset values
        if round_ == 0:
            await bench.write(regs.CMD_PROD, 0x55, expect=OKAY)
        elif round_ == 1:
            await bench.read(regs.SHAPE)
        else:
            await bench.write(regs.SHAPE, 9 | 9 << 8, expect=OKAY)
        bench.slow_responses = True
        await bench.read_all()
        await bench.check_ports()
        await bench.check_irq()


@cocotb.test()
async def random_accesses(dut):
    """Random reads and writes over the whole map, with side inputs and events changing under them."""
    bench = await start(dut, 12)
    rng = bench.rng
    inputs = bench.model.inputs
    offsets = sorted(regs.STORED) + sorted(regs.READ_ONLY) + [regs.CMD_CONS, regs.INT_STATUS, regs.UELOG_PENDING,
                                                              regs.ERRLOG_POP]
    offsets += regs.counter_offsets() + regs.uelog_offsets() + [0x038, 0x06C, 0x08C, 0x1B8, 0x29C, 0xFFC]
    for step in range(1500):
        choice = rng.random()
        offset = rng.choice(offsets)
        if choice < 0.45:
            await bench.read(offset)
        elif choice < 0.8:
            if offset in regs.STORED and rng.random() < 0.8:
                data = legal_value(rng, offset)
            else:
                data = rng.getrandbits(32)
                if offset in (regs.SHAPE, regs.BUBBLE, regs.CMD_SIZE, regs.CPL_SIZE):
                    data &= regs.STORED[offset][1]
            strobes = 0xF if rng.random() < 0.7 else rng.getrandbits(4)
            if offset in (regs.ERRLOG_POP, regs.UELOG_PENDING, regs.INT_STATUS) and rng.random() < 0.5:
                strobes = 0xF
            await bench.write(offset, data, strobes)
        elif choice < 0.9:
            name = rng.choice(("pipe_empty", "halted", "reset_done", "ring_idle"))
            setattr(inputs, name, rng.getrandbits(1))
            inputs.cmd_cons = rng.getrandbits(20)
            inputs.cpl_prod = rng.getrandbits(20)
            inputs.halt_code, inputs.halt_opcode = rng.getrandbits(8), rng.getrandbits(8)
            await bench.idle(2)
        else:
            events = {}
            if rng.random() < 0.3:
                events["halt"] = 1
            if rng.random() < 0.3:
                events["reset_done"] = 1
            if rng.random() < 0.5:
                ram = rng.randrange(regs.RAMS)
                events["errors"] = [error_event(rng, ram, rng.randrange(4), addr=rng.randrange(8))]
            bench.next_events = events
            await bench.idle(2)
        if step % 100 == 0:
            await bench.check_irq()
            await bench.check_ports()


@cocotb.test()
async def ecmp_registers(dut):
    """ECMP_WINDOW and ECMP_SEED: reset 0, stored bits, strobes, effect at the accepting edge; ECMP_GEOMETRY."""
    bench = await start(dut, 17)
    rng = bench.rng
    model = bench.model
    await bench.check_ports()
    for offset in (regs.ECMP_WINDOW, regs.ECMP_SEED, regs.ECMP_GEOMETRY, regs.GEOMETRY, regs.VERSION):
        await bench.read(offset)
    geometry, _ = await bench.read(regs.ECMP_GEOMETRY)
    assert geometry == GROUP_BITS | SLOT_BITS << 4, f"ECMP_GEOMETRY {geometry:#x} for {GROUP_BITS}/{SLOT_BITS}"
    latency, _ = await bench.read(regs.GEOMETRY)
    assert latency >> 24 == regs.LATENCY, f"GEOMETRY latency {latency >> 24}"

    # stored bits: ENABLE and BASE, the seed's low half; the other bits read 0
    for offset, ones in ((regs.ECMP_WINDOW, 0x000FF001), (regs.ECMP_SEED, 0x0000FFFF)):
        for data in (0xFFFFFFFF, 0x00000000, 0xFFF00FFE, 0x000FF001, 0x5A5A5A5A, 0xA5A5A5A5):
            await bench.write(offset, data, expect=OKAY)
            value, _ = await bench.read(offset)
            assert value == data & ones, f"{offset:#05x} reads {value:#x} after writing {data:#x}"
            await bench.check_ports()
        for strobes in (0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x0):
            await bench.write(offset, rng.getrandbits(32), strobes, expect=OKAY)
            await bench.read(offset)
            await bench.check_ports()

    # ECMP_GEOMETRY is read-only, and neighbours leave the ECMP registers alone
    await bench.write(regs.ECMP_WINDOW, 0x00037001, expect=OKAY)
    await bench.write(regs.ECMP_SEED, 0x1234, expect=OKAY)
    for offset, response in ((regs.ECMP_GEOMETRY, OKAY), (0x08C, SLVERR), (regs.URPF_DISCARD_HI, OKAY)):
        await bench.write(offset, 0xFFFFFFFF, expect=response)
        for read_offset in (regs.ECMP_WINDOW, regs.ECMP_SEED, regs.ECMP_GEOMETRY):
            await bench.read(read_offset)
        await bench.check_ports()
    await bench.read(0x08C)

    # each write reaches the ports at the edge that accepts it, whatever the channel delays
    cases = [(regs.ECMP_WINDOW, 0x000FF001, 0xF), (regs.ECMP_WINDOW, 0x00000000, 0xF),
             (regs.ECMP_WINDOW, 0xFFFFFFFF, 0x1), (regs.ECMP_WINDOW, 0xFFFFFFFF, 0x6),
             (regs.ECMP_SEED, 0xFFFF, 0x3), (regs.ECMP_SEED, 0x0000, 0x2), (regs.ECMP_SEED, 0xBEEF, 0xF)]
    cases += [(rng.choice((regs.ECMP_WINDOW, regs.ECMP_SEED)), rng.getrandbits(32),
               0xF if rng.random() < 0.5 else rng.getrandbits(4)) for _ in range(30)]
    for offset, data, strobes in cases:
        response = await bench.timed_write(offset, data, strobes, rng.choice((0, 0, 1, 2)),
                                           rng.choice((0, 0, 1, 2)))
        assert response == OKAY
        await bench.read(offset)

    # back to back, window and seed in turn
    for _ in range(12):
        offset = rng.choice((regs.ECMP_WINDOW, regs.ECMP_SEED))
        await bench.timed_write(offset, rng.getrandbits(32), 0xF, 0, 0)
    await bench.check_ports()

    # a read accepted at the edge of the write returns the value from before it
    for offset in (regs.ECMP_WINDOW, regs.ECMP_SEED, regs.ECMP_WINDOW, regs.ECMP_SEED):
        old = model.stored[offset]
        data = rng.getrandbits(32) | 1
        bench.offer_write(offset, data, offset, True)
        sample = await bench.tick()
        assert sample["awready"] and sample["wready"] and sample["arready"], "write and read not taken together"
        assert model.write(offset, data) == OKAY
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_arvalid.value = 0
        sample = await bench.tick()
        bench.drive_idle_axi()
        assert sample["bvalid"] and sample["bresp"] == OKAY
        assert sample["rvalid"] and sample["rresp"] == OKAY and sample["rdata"] == old, \
            f"read taken with the write of {offset:#05x}: {sample['rdata']:#x}, expected the old {old:#x}"
        assert {name: sample[name] for name in REGISTER_PORTS} == register_ports(model)
        await bench.idle(1)
        await bench.read(offset)


@cocotb.test()
async def ecmp_counters(dut):
    """Counters 17 and 18 count their own strobes, wrap, and latch HI in the second counter group; the scrub
    passes of the group and member tables count in counter 12."""
    bench = await start(dut, 18)
    rng = bench.rng
    model = bench.model
    ecmp = (regs.CNT_ECMP_RESOLVED, regs.CNT_ECMP_EMPTY)
    for index in ecmp:
        await count_own_strobes(bench, index)

    # passes of the two ECMP scrubbers, alone, together and with the others
    before = model.counters[regs.CNT_SCRUB_PASSES]
    group, member = 1 << regs.RAM_GROUP, 1 << regs.RAM_MEMBER
    passes = iter([group, member, group | member, 0, member, (1 << regs.RAMS) - 1, group])
    bench.pass_source = lambda: next(passes, 0)
    await bench.idle(10)
    bench.pass_source = None
    await bench.idle(2)
    assert model.counters[regs.CNT_SCRUB_PASSES] == before + 1 + 1 + 2 + 1 + regs.RAMS + 1
    await bench.read_counter(regs.CNT_SCRUB_PASSES)

    # all strobes at once
    bench.count_source = lambda: random_strobes(rng)
    bench.pass_source = lambda: rng.getrandbits(regs.RAMS) if rng.random() < 0.2 else 0
    await bench.idle(100)
    bench.count_source = None
    bench.pass_source = None
    await bench.idle(2)
    await bench.read_counters()

    for index in ecmp:
        await wrap_counter(bench, index)
    for index in ecmp:
        await carry_into_high(bench, index)

    # HI holds the high half latched by the last LO read, across the two counter groups
    values = await set_random_counters(bench)
    for index in (17, 0, 18, 16, 15, 18, 17, 3):
        await bench.read(regs.COUNTER_BASE + 8 * index)
        other = rng.choice((0, 15, 16, 17, 18))
        high, _ = await bench.read(regs.COUNTER_BASE + 8 * other + 4)
        assert high == values[index] >> 32, f"HI of counter {other} after LO of counter {index}: {high:#x}"

    # the counter page ends after counter 18
    for offset in (regs.COUNTER_BASE + 8 * regs.COUNTERS, regs.COUNTER_BASE + 8 * regs.COUNTERS + 4):
        await bench.read(offset)
        await bench.write(offset, rng.getrandbits(32), expect=SLVERR)
    await bench.write(regs.COUNTER_BASE + 8 * regs.CNT_ECMP_EMPTY, 0, expect=OKAY)
    await bench.read(regs.COUNTER_BASE + 8 * regs.CNT_ECMP_EMPTY)


@cocotb.test()
async def ecmp_error_log(dut):
    """Errors of the group table (RAM 11) and the member table (RAM 12): entries, order, suppression, overflow,
    counters, causes and the held uncorrectable addresses."""
    bench = await start(dut, 19)
    rng = bench.rng
    model = bench.model
    group_ram, member_ram = regs.RAM_GROUP, regs.RAM_MEMBER

    def ecmp_event(ram, kind, addr=None):
        limit = 1 << (GROUP_BITS if ram == group_ram else SLOT_BITS - 1)
        return error_event(rng, ram, kind, addr=rng.randrange(limit) if addr is None else addr)

    async def drain(expected_rams=None):
        await bench.read(regs.ERRLOG_STATUS)
        rams = []
        while model.log:
            rams.append(model.log[0]["ram"])
            await bench.read(regs.ERRLOG_DATA0)
            await bench.read(regs.ERRLOG_DATA1)
            await bench.write(regs.ERRLOG_POP, 1, expect=OKAY)
        await bench.read(regs.ERRLOG_STATUS)
        if expected_rams is not None:
            assert rams == expected_rams, f"log held RAMs {rams}, expected {expected_rams}"

    # every kind from both tables
    for ram in (group_ram, member_ram):
        for kind in (regs.KIND_CORRECTED, regs.KIND_UNCORRECTABLE, regs.KIND_FORMAT, regs.KIND_MAP_FAULT):
            bench.next_events = {"errors": [ecmp_event(ram, kind)]}
            await bench.idle(2)
    await drain([group_ram] * 4 + [member_ram] * 4)
    await bench.read(regs.INT_STATUS)
    for index in (regs.CNT_CORRECTED, regs.CNT_UNCORRECTABLE):
        await bench.read(regs.COUNTER_BASE + 8 * index)
    assert model.counters[regs.CNT_CORRECTED] == 2 and model.counters[regs.CNT_UNCORRECTABLE] == 2

    # one cycle, several RAMs: lowest RAM first
    for rams in ((member_ram, group_ram), (group_ram, member_ram, 10, 0), (12, 9, 11, 8, 7)):
        bench.next_events = {"errors": [ecmp_event(ram, regs.KIND_CORRECTED) if ram >= group_ram else
                                        error_event(rng, ram, regs.KIND_FORMAT) for ram in rams]}
        await bench.idle(2)
        await drain(sorted(rams))

    # a corrected address already held in the member table's entries is not entered again; the same
    # address in the group table is another word
    word = rng.randrange(1 << (SLOT_BITS - 1))
    for ram, kind in ((member_ram, regs.KIND_CORRECTED), (member_ram, regs.KIND_CORRECTED),
                      (group_ram, regs.KIND_CORRECTED), (member_ram, regs.KIND_UNCORRECTABLE),
                      (member_ram, regs.KIND_CORRECTED), (group_ram, regs.KIND_CORRECTED)):
        bench.next_events = {"errors": [ecmp_event(ram, kind, addr=word & ((1 << GROUP_BITS) - 1)
                                                   if ram == group_ram else word)]}
        await bench.idle(2)
    await drain([member_ram, group_ram, member_ram])

    # overflow: with the FIFO full, a second event of a staged table is lost
    for _ in range(regs.LOG_DEPTH):
        bench.next_events = {"errors": [error_event(rng, rng.randrange(11), regs.KIND_FORMAT)]}
        await bench.idle(2)
    await bench.read(regs.ERRLOG_STATUS)
    assert len(model.log) == regs.LOG_DEPTH and model.overflow == 0
    await bench.write(regs.INT_STATUS, 0xFF, expect=OKAY)
    for ram in (group_ram, member_ram, group_ram):
        bench.next_events = {"errors": [ecmp_event(ram, regs.KIND_FORMAT)]}
        await bench.idle(1)
    bench.next_events = {"errors": [ecmp_event(member_ram, regs.KIND_FORMAT)]}
    await bench.idle(2)
    await bench.read(regs.ERRLOG_STATUS)
    assert model.overflow == 2, f"overflow count {model.overflow}"
    await bench.read(regs.INT_STATUS)
    assert model.int_status >> regs.INT_LOG_OVERFLOW & 1
    # the staged entries enter as room is made, group table first
    await drain()
    await bench.read(regs.ERRLOG_STATUS)

    # held uncorrectable addresses of RAMs 11 and 12
    await bench.write(regs.UELOG_PENDING, (1 << regs.RAMS) - 1, expect=OKAY)
    first = {ram: ecmp_event(ram, regs.KIND_UNCORRECTABLE) for ram in (group_ram, member_ram)}
    bench.next_events = {"errors": list(first.values())}
    await bench.idle(2)
    bench.next_events = {"errors": [ecmp_event(ram, regs.KIND_UNCORRECTABLE) for ram in (group_ram, member_ram)]}
    await bench.idle(2)
    await bench.read(regs.UELOG_PENDING)
    for ram in (group_ram, member_ram):
        address, _ = await bench.read(regs.UELOG_BASE + 4 * ram)
        assert address == first[ram]["addr"], f"UELOG_ADDR {ram} holds {address:#x}"
    assert model.ue_pending[group_ram] and model.ue_pending[member_ram]
    await bench.read(regs.UELOG_BASE + 4 * regs.RAMS)
    # bits 11 and 12 sit in byte 1, so a write of byte 0 alone clears neither
    await bench.write(regs.UELOG_PENDING, 1 << group_ram | 1 << member_ram, 0x1, expect=OKAY)
    await bench.read(regs.UELOG_PENDING)
    assert model.ue_pending[group_ram] and model.ue_pending[member_ram]
    await bench.write(regs.UELOG_PENDING, 1 << member_ram, 0x2, expect=OKAY)
    await bench.read(regs.UELOG_PENDING)
    assert model.ue_pending[group_ram] and not model.ue_pending[member_ram]
    second = ecmp_event(member_ram, regs.KIND_UNCORRECTABLE)
    bench.next_events = {"errors": [second, ecmp_event(group_ram, regs.KIND_UNCORRECTABLE)]}
    await bench.idle(2)
    await bench.read(regs.UELOG_PENDING)
    for ram in (group_ram, member_ram):
        await bench.read(regs.UELOG_BASE + 4 * ram)
    assert model.ue_addr[member_ram] == second["addr"] and model.ue_addr[group_ram] == first[group_ram]["addr"]
    # once cleared, the group table holds its next uncorrectable address
    await bench.write(regs.UELOG_PENDING, 1 << group_ram, expect=OKAY)
    await bench.read(regs.UELOG_PENDING)
    third = ecmp_event(group_ram, regs.KIND_UNCORRECTABLE)
    bench.next_events = {"errors": [third]}
    await bench.idle(2)
    await bench.read(regs.UELOG_PENDING)
    await bench.read(regs.UELOG_BASE + 4 * group_ram)
    assert model.ue_addr[group_ram] == third["addr"]
    await drain()
    await bench.read(regs.INT_STATUS)
    await bench.check_irq()


@cocotb.test()
async def acl_registers_and_error_log(dut):
    """ACL_CTRL and ACL_GEOMETRY; counters 19 to 22; every ACL RAM in the error log with its five-bit RAM field,
    the low field reading 15, a rule row codeword up to 5, and the held uncorrectable addresses of RAMs 13 to 22."""
    bench = await start(dut, 19)
    rng = bench.rng
    model = bench.model
    await bench.check_ports()
    geometry, _ = await bench.read(regs.ACL_GEOMETRY)
    assert geometry == (regs.ACL_LEVELS | ACL_WORD_BITS << 4 | regs.ACL_BANKS << 8 | ACL_ROW_BITS << 16), \
        f"ACL_GEOMETRY {geometry:#x} for {ACL_WORD_BITS}/{ACL_ROW_BITS}"
    version, _ = await bench.read(regs.VERSION)
    assert version == 0x00010003, f"VERSION {version:#x}"

    # the enable: one stored bit, byte strobes, read-only geometry beside it
    for data, strobes in ((0xFFFFFFFF, 0xF), (0x0, 0xF), (0x1, 0x1), (0x0, 0xE), (0xFFFFFFFE, 0xF), (0x1, 0x0)):
        await bench.write(regs.ACL_CTRL, data, strobes, expect=OKAY)
        await bench.read(regs.ACL_CTRL)
        await bench.check_ports()
    await bench.write(regs.ACL_GEOMETRY, 0xFFFFFFFF, expect=OKAY)
    await bench.read(regs.ACL_GEOMETRY)
    for _ in range(10):
        response = await bench.timed_write(regs.ACL_CTRL, rng.getrandbits(32), 0xF, rng.choice((0, 1, 2)),
                                           rng.choice((0, 1, 2)))
        assert response == OKAY
        await bench.read(regs.ACL_CTRL)

    # counters 19 to 22 count their own strobes, in the second counter group
    for index in (regs.CNT_ACL_CLASSIFIED, regs.CNT_ACL_MATCHES, regs.CNT_ACL_NO_MATCH, regs.CNT_ACL_POISONED):
        await count_own_strobes(bench, index)

    async def drain(expected_rams):
        rams = []
        while model.log:
            rams.append(model.log[0]["ram"])
            await bench.read(regs.ERRLOG_DATA0)
            await bench.read(regs.ERRLOG_DATA1)
            await bench.write(regs.ERRLOG_POP, 1, expect=OKAY)
        await bench.read(regs.ERRLOG_STATUS)
        assert rams == expected_rams, f"log held RAMs {rams}, expected {expected_rams}"

    # every ACL RAM with every kind, the rule RAM with codewords 4 and 5
    acl_rams = list(range(regs.RAM_ACL_ROOT, regs.RAM_ACL_RULE + 1))
    for ram in acl_rams:
        for kind in (regs.KIND_CORRECTED, regs.KIND_UNCORRECTABLE, regs.KIND_FORMAT):
            event = error_event(rng, ram, kind)
            if ram == regs.RAM_ACL_RULE:
                event["codeword"] = 4 + (kind & 1)
            bench.next_events = {"errors": [event]}
            await bench.idle(2)
        await drain([ram] * 3)

    # one cycle with RAMs on both sides of 15: lowest first
    for rams in ((22, 14, 12, 0), (21, 20, 19, 18, 17, 16, 15, 13), (22, 13, 11)):
        bench.next_events = {"errors": [error_event(rng, ram, regs.KIND_FORMAT) for ram in rams]}
        await bench.idle(2)
        await drain(sorted(rams))

    # held uncorrectable addresses of the ACL RAMs, cleared in byte 1 and byte 2
    await bench.write(regs.UELOG_PENDING, (1 << regs.RAMS) - 1, expect=OKAY)
    first = {ram: error_event(rng, ram, regs.KIND_UNCORRECTABLE) for ram in acl_rams}
    bench.next_events = {"errors": list(first.values())}
    await bench.idle(2)
    bench.next_events = {"errors": [error_event(rng, ram, regs.KIND_UNCORRECTABLE) for ram in acl_rams]}
    await bench.idle(2)
    await bench.read(regs.UELOG_PENDING)
    for ram in acl_rams:
        address, _ = await bench.read(regs.UELOG_BASE + 4 * ram)
        assert address == first[ram]["addr"], f"UELOG_ADDR {ram} holds {address:#x}"
    await bench.write(regs.UELOG_PENDING, 1 << regs.RAM_ACL_ROOT | 1 << regs.RAM_ACL_RULE, 0x2, expect=OKAY)
    await bench.read(regs.UELOG_PENDING)
    assert not model.ue_pending[regs.RAM_ACL_ROOT] and model.ue_pending[regs.RAM_ACL_RULE]
    await bench.write(regs.UELOG_PENDING, 1 << regs.RAM_ACL_RULE, 0x4, expect=OKAY)
    await bench.read(regs.UELOG_PENDING)
    assert not model.ue_pending[regs.RAM_ACL_RULE]
    await bench.read(regs.UELOG_BASE + 4 * regs.RAMS)
    while model.log:
        await bench.write(regs.ERRLOG_POP, 1, expect=OKAY)
    await bench.read(regs.ERRLOG_STATUS)
    await bench.read(regs.INT_STATUS)
    await bench.check_irq()

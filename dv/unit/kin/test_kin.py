"""Unit tests of om_kin: the key port's ready decision, result credits, forced bubbles and tokens.

The model follows the Latency and rate and Write slots sections of the specification: the ready of
a cycle is decided in the cycle before from the enables, the free credits counting the key that
cycle may take, and the bubble due after BUBBLE consecutive admissions while a write waits.
Inputs change in the middle of the cycle, so a ready that followed tvalid within the cycle would
be seen by the bound checker.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from tb.defs import OM

CLOCK_PS = 2500
CREDITS = OM["OM_RESULT_CREDITS"]
TOKEN_MASK_BITS = OM["OM_TOK_MASK_BITS"]


def normalize(address, family):
    return (address & 0xFFFFFFFF) << 96 if family == OM["OM_FAMILY_IPV4"] else address


def bin_bits(key, width):
    return key >> (128 - width)


class KinModel:
    def __init__(self):
        self.credits = CREDITS
        self.run = 0
        self.ready = 0
        self.cause = "disabled"

    def step(self, s):
        """One cycle with inputs s; returns what the cycle must show."""
        admit = s["tvalid"] and self.ready
        shown = {"tready": self.ready, "tok_ready": int(not admit), "admit": admit,
                 "stall": self.cause if s["tvalid"] and not self.ready else None}
        assert not (admit and self.credits == 0)
        self.credits += s["credit_return"] - admit
        assert 0 <= self.credits <= CREDITS, "the bench returned more credits than it took"
        self.run = min(self.run + 1, 63) if admit else 0
        enabled = s["lookup_en"] and s["init_done"]
        bubble = self.run >= s["bubble_limit"] and s["write_waiting"]
        self.ready = int(enabled and self.credits > 0 and not bubble)
        self.cause = "disabled" if not enabled else "credit" if self.credits == 0 else "bubble"
        return shown


class KinBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = KinModel()
        self.outstanding = 0
        self.stage0 = None
        self.stage1 = None
        self.widths = (16, 23)
        self.counts = {"admit": 0, "token": 0, "credit": 0, "bubble": 0, "disabled": 0, "full": 0}
        self.settings = {"lookup_en": 1, "init_done": 1, "bubble_limit": 63, "key_rate": 0.8, "token_rate": 0.3,
                         "waiting_rate": 0.0, "return_rate": 0.7, "hold_returns": False}

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("s_key_tvalid", "s_key_tdata", "kin_lookup_en", "kin_init_done", "kin_write_waiting",
                     "kin_tok_valid", "kin_tok_mask", "kin_credit_return"):
            getattr(dut, name).value = 0
        dut.kin_bubble_limit.value = 63
        dut.kin_w_ipv4.value, dut.kin_w_ipv6.value = self.widths
        for _ in range(3):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.s_key_tready.value) == 0, "key port open in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model = KinModel()
        self.outstanding = 0
        self.stage0 = self.stage1 = None

    async def cycle(self):
        """Drive at the falling edge, check before the rising edge, move past it."""
        dut, rng, settings = self.dut, self.rng, self.settings
        await FallingEdge(dut.clk)
        s = {
            "tvalid": int(rng.random() < settings["key_rate"]),
            "lookup_en": settings["lookup_en"],
            "init_done": settings["init_done"],
            "bubble_limit": settings["bubble_limit"],
            "write_waiting": int(rng.random() < settings["waiting_rate"]),
            "tok_valid": int(rng.random() < settings["token_rate"]),
            "credit_return": int(self.outstanding > 0 and not settings["hold_returns"]
                                 and rng.random() < settings["return_rate"]),
        }
        family = rng.getrandbits(1)
        address, tag, vrf = rng.getrandbits(128), rng.getrandbits(16), rng.getrandbits(12)
        mask = rng.randrange(1, 1 << TOKEN_MASK_BITS)
        dut.s_key_tvalid.value = s["tvalid"]
        dut.s_key_tdata.value = (address | tag << 128 | vrf << 144 | family << 156
                                 | rng.getrandbits(3) << 157)
        dut.kin_lookup_en.value = s["lookup_en"]
        dut.kin_init_done.value = s["init_done"]
        dut.kin_bubble_limit.value = s["bubble_limit"]
        dut.kin_write_waiting.value = s["write_waiting"]
        dut.kin_tok_valid.value = s["tok_valid"]
        dut.kin_tok_mask.value = mask
        dut.kin_credit_return.value = s["credit_return"]

        await ReadOnly()
        shown = self.model.step(s)
        got = {
            "tready": int(dut.s_key_tready.value),
            "tok_ready": int(dut.kin_tok_ready.value),
            "stall": {(1, 0, 0): "credit", (0, 1, 0): "bubble", (0, 0, 1): "disabled", (0, 0, 0): None}.get(
                (int(dut.kin_stall_credit.value), int(dut.kin_stall_bubble.value),
                 int(dut.kin_stall_disabled.value)), "several"),
        }
        for name in got:
            assert got[name] == shown[name], f"{name} is {got[name]}, expected {shown[name]}"
        if self.stage1 is not None:
            self.check_stage1()
        busy = int(self.stage0 is not None and self.stage0 != "idle" or self.stage1 is not None
                   and self.stage1 != "idle")
        assert int(dut.kin_busy.value) == busy, f"kin_busy {int(dut.kin_busy.value)}, expected {busy}"

        # what enters stage 0 at this edge
        self.stage1 = self.stage0
        if shown["admit"]:
            self.stage0 = ("key", normalize(address, family), tag, vrf, family)
            self.outstanding += 1
            self.counts["admit"] += 1
        elif s["tok_valid"]:
            self.stage0 = ("token", mask)
            self.counts["token"] += 1
        else:
            self.stage0 = "idle"
        self.outstanding -= s["credit_return"]
        if shown["stall"]:
            self.counts[shown["stall"]] += 1
        if self.model.credits == 0:
            self.counts["full"] += 1
        await RisingEdge(dut.clk)

    def check_stage1(self):
        dut = self.dut
        item = self.stage1
        valid, mask = int(dut.kin_valid_s1.value), int(dut.kin_tok_mask_s1.value)
        if item == "idle":
            assert valid == 0 and mask == 0, "stage 1 not empty"
        elif item[0] == "token":
            assert valid == 0 and mask == item[1], f"stage 1 token {mask:#x}, expected {item[1]:#x}"
        else:
            _, key, tag, vrf, family = item
            width = self.widths[family]
            got = (int(dut.kin_key_s1.value), int(dut.kin_tag_s1.value), int(dut.kin_vrf_s1.value),
                   int(dut.kin_family_s1.value), int(dut.kin_bin_s1.value))
            expected = (key, tag, vrf, family, bin_bits(key, width))
            assert valid == 1 and mask == 0 and got == expected, \
                f"stage 1 key {[hex(v) for v in got]}, expected {[hex(v) for v in expected]}"

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()


async def start(dut, seed):
    # a falling reset edge before the first clock edge, so registers that start from random values are
    # reset at once, as the asynchronous reset does in silicon
    dut.rst_n.value = 1
    await Timer(CLOCK_PS // 10, unit="ps")
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    bench = KinBench(dut, seed * 7919 + cocotb.RANDOM_SEED)
    await bench.reset()
    return bench


@cocotb.test()
async def credits_and_tokens(dut):
    """Keys take credits, returns give them back, tokens fill every gap; the port closes at zero credits."""
    bench = await start(dut, 1)
    await bench.run(400)
    bench.settings["hold_returns"] = True
    bench.settings["key_rate"] = 1.0
    await bench.run(150)
    assert bench.model.credits == 0 and bench.counts["credit"] > 0
    bench.settings["hold_returns"] = False
    bench.settings["return_rate"] = 0.3
    await bench.run(400)
    bench.settings["return_rate"] = 1.0
    bench.settings["key_rate"] = 0.0
    await bench.run(100)
    assert bench.model.credits == CREDITS
    dut._log.info("counts %s", bench.counts)
    assert bench.counts["token"] > 100 and bench.counts["full"] > 10


@cocotb.test()
async def forced_bubbles(dut):
    """A bubble after exactly BUBBLE consecutive admissions while a write waits, for several limits."""
    bench = await start(dut, 2)
    bench.settings.update(key_rate=1.0, return_rate=1.0, token_rate=0.5)
    for limit, waiting in ((1, 1.0), (2, 1.0), (5, 0.5), (17, 1.0), (63, 1.0), (63, 0.0), (8, 0.1)):
        bench.settings.update(bubble_limit=limit, waiting_rate=waiting)
        before = bench.counts["bubble"]
        await bench.run(300)
        if waiting == 1.0:
            assert bench.counts["bubble"] - before >= 300 // (limit + 1) - 1, "too few bubbles"
        if waiting == 0.0:
            assert bench.counts["bubble"] == before, "bubble with no write waiting"
    dut._log.info("counts %s", bench.counts)


@cocotb.test()
async def enables_widths_and_reset(dut):
    """Port closed while disabled or before init done; bin widths from 8 to 24; reset in traffic."""
    bench = await start(dut, 3)
    rng = bench.rng
    for lookup_en, init_done in ((0, 1), (1, 0), (0, 0), (1, 1)):
        bench.settings.update(lookup_en=lookup_en, init_done=init_done)
        await bench.run(50)
    assert bench.counts["disabled"] > 0
    for _ in range(12):
        # widths change only while the pipeline is empty
        bench.settings.update(key_rate=0.0, token_rate=0.0)
        await bench.run(4)
        bench.widths = (rng.randint(8, 24), rng.randint(8, 24))
        dut.kin_w_ipv4.value, dut.kin_w_ipv6.value = bench.widths
        bench.settings.update(key_rate=0.9, token_rate=0.2)
        await bench.run(40)
    for _ in range(3):
        await bench.run(rng.randint(5, 60))
        await bench.reset()
        bench.settings.update(lookup_en=1, init_done=1)
        await bench.run(100)

"""Unit tests of om_res: resolution of the candidates, in-order output and result credits.

The model follows the Resolution section of the specification and the result stream rules: a
lookup at stage 48 is presented at stage 51 when no earlier result waits, results leave in order,
tdata holds until the transfer, and a credit returns with every transfer. The bench plays the
intake: it sends a lookup only while it holds one of the 64 credits.
"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from tb.defs import OM

CLOCK_PS = 2500
CREDITS = OM["OM_RESULT_CREDITS"]
ENGINES = OM["OM_ENGINES"]
MISS, HIT, POISON = OM["OM_STATUS_MISS"], OM["OM_STATUS_HIT"], OM["OM_STATUS_POISON"]
TO_RESULT = OM["OM_STAGE_RESULT"] - OM["OM_STAGE_WALK_DONE"]
TO_COUNT = TO_RESULT - 1


def resolve(c):
    """Return (status, length, result, answered by the short-prefix table)."""
    if c["dir_poison"] or c["vdef_poison"] or any(c["eng_poison"]):
        return POISON, 0, 0, False
    best = None
    from_spt = False
    if c["bin_hit"]:
        for engine in range(ENGINES):
            if c["eng_hit"][engine] and (best is None or c["eng_len"][engine] > best[0]):
                best = (c["eng_len"][engine], c["eng_result"][engine])
        if c["def_valid"] and (best is None or c["def_len"] > best[0]):
            best = (c["def_len"], c["def_result"])
    elif c["spt_hit"]:
        best = (c["spt_len"], c["spt_result"])
        from_spt = True
    if best is None and c["vdef_valid"]:
        best = (0, c["vdef_result"])
    if best is None:
        return MISS, 0, 0, False
    return HIT, best[0], best[1], from_spt


def random_candidates(rng, poison_rate):
    lengths = (0, 8, 16, 24, 32, 48, 64, 96, 128)
    return {
        "tag": rng.getrandbits(16),
        "eng_hit": [int(rng.random() < 0.4) for _ in range(ENGINES)],
        "eng_len": [rng.choice(lengths) for _ in range(ENGINES)],
        "eng_result": [rng.getrandbits(20) for _ in range(ENGINES)],
        "eng_poison": [int(rng.random() < poison_rate) for _ in range(ENGINES)],
        "bin_hit": int(rng.random() < 0.6),
        "dir_poison": int(rng.random() < poison_rate),
        "def_valid": int(rng.random() < 0.5),
        "def_len": rng.choice(lengths),
        "def_result": rng.getrandbits(20),
        "spt_hit": int(rng.random() < 0.5),
        "spt_len": rng.randint(1, 24),
        "spt_result": rng.getrandbits(20),
        "vdef_valid": int(rng.random() < 0.5),
        "vdef_result": rng.getrandbits(20),
        "vdef_poison": int(rng.random() < poison_rate),
    }


class ResBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle_number = 0
        self.clear()
        self.settings = {"lookup_rate": 0.8, "ready_rate": 1.0, "poison_rate": 0.02}
        self.stats = {"sent": 0, "taken": 0, "late": 0, "credit_wait": 0, "spt": 0, "ties": 0}

    def clear(self):
        self.pending = deque()
        self.counted = deque()
        self.credits = CREDITS
        self.shown = None

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.drive(None)
        dut.m_res_tready.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.m_res_tvalid.value) == 0, "result valid in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.clear()

    def drive(self, c):
        dut = self.dut
        dut.res_valid_s48.value = int(c is not None)
        c = c or random_candidates(self.rng, 0.5)
        dut.res_tag_s48.value = c["tag"]
        dut.res_eng_hit_s48.value = sum(bit << e for e, bit in enumerate(c["eng_hit"]))
        dut.res_eng_len_s48.value = sum(value << (8 * e) for e, value in enumerate(c["eng_len"]))
        dut.res_eng_result_s48.value = sum(value << (20 * e) for e, value in enumerate(c["eng_result"]))
        dut.res_eng_poison_s48.value = sum(bit << e for e, bit in enumerate(c["eng_poison"]))
        for name in ("bin_hit", "dir_poison", "def_valid", "def_len", "def_result", "spt_hit", "spt_len",
                     "spt_result", "vdef_valid", "vdef_result", "vdef_poison"):
            getattr(dut, f"res_{name}_s48").value = c[name]

    async def cycle(self):
        dut, rng, settings = self.dut, self.rng, self.settings
        now = self.cycle_number
        await FallingEdge(dut.clk)
        candidates = None
        if rng.random() < settings["lookup_rate"]:
            if self.credits:
                candidates = random_candidates(rng, settings["poison_rate"])
                self.credits -= 1
            else:
                self.stats["credit_wait"] += 1
        self.drive(candidates)
        ready = int(rng.random() < settings["ready_rate"])
        dut.m_res_tready.value = ready
        if candidates is not None:
            status, length, result, from_spt = resolve(candidates)
            word = result | length << 20 | status << 28 | candidates["tag"] << 32
            self.pending.append((now + TO_RESULT, word))
            self.counted.append((now + TO_COUNT, status, from_spt))
            self.stats["sent"] += 1
            self.stats["spt"] += from_spt
            hits = [candidates["eng_len"][e] for e in range(ENGINES) if candidates["eng_hit"][e]]
            self.stats["ties"] += int(len(hits) != len(set(hits)))

        await ReadOnly()
        empty = len(self.pending) == int(candidates is not None)
        assert int(dut.res_empty.value) == int(empty), f"cycle {now}: res_empty {int(dut.res_empty.value)}"
        tvalid = int(dut.m_res_tvalid.value)
        tdata = int(dut.m_res_tdata.value) if tvalid else 0
        due = bool(self.pending) and self.pending[0][0] <= now
        assert tvalid == int(due), f"cycle {now}: tvalid {tvalid}, a result due {due}"
        if tvalid:
            expected = self.pending[0][1]
            assert tdata == expected, f"cycle {now}: result {tdata:#014x}, expected {expected:#014x}"
            if self.shown is not None:
                assert self.shown == tdata, "tdata changed before the transfer"
            self.stats["late"] += int(self.pending[0][0] < now)
        transfer = tvalid and ready
        assert int(dut.res_credit_return.value) == int(transfer), "credit return differs from the transfer"
        self.shown = None if transfer or not tvalid else tdata
        if transfer:
            self.pending.popleft()
            self.credits += 1
            self.stats["taken"] += 1

        strobes = tuple(int(getattr(dut, "res_cnt_" + name).value) for name in ("lookup", "hit", "miss", "poison",
                                                                                 "spt"))
        if self.counted and self.counted[0][0] == now:
            _, status, from_spt = self.counted.popleft()
            expected = (1, int(status == HIT), int(status == MISS), int(status == POISON), int(from_spt))
        else:
            expected = (0, 0, 0, 0, 0)
        assert strobes == expected, f"cycle {now}: count strobes {strobes}, expected {expected}"
        await RisingEdge(dut.clk)
        self.cycle_number += 1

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
    bench = ResBench(dut, seed * 7919 + cocotb.RANDOM_SEED)
    await bench.reset()
    return bench


@cocotb.test()
async def resolution_on_time(dut):
    """With the sink always ready every result leaves exactly three cycles after stage 48."""
    bench = await start(dut, 1)
    await bench.run(3000)
    bench.settings["lookup_rate"] = 0.0
    await bench.run(10)
    dut._log.info("stats %s", bench.stats)
    assert bench.stats["late"] == 0 and bench.stats["sent"] == bench.stats["taken"]
    assert bench.stats["spt"] > 50 and bench.stats["ties"] > 50


@cocotb.test()
async def backpressure(dut):
    """A stalled sink fills all 64 result slots; nothing is lost, order holds, credits come back."""
    bench = await start(dut, 2)
    for ready_rate, cycles in ((0.5, 500), (0.0, 150), (1.0, 100), (0.1, 600), (0.9, 400), (0.0, 80),
                               (1.0, 200)):
        bench.settings["ready_rate"] = ready_rate
        await bench.run(cycles)
    bench.settings["lookup_rate"] = 0.0
    await bench.run(80)
    dut._log.info("stats %s", bench.stats)
    assert bench.stats["sent"] == bench.stats["taken"] and bench.credits == CREDITS
    assert bench.stats["credit_wait"] > 0 and bench.stats["late"] > 0


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with results waiting empties the block; traffic resumes at once."""
    bench = await start(dut, 3)
    bench.settings["ready_rate"] = 0.3
    for _ in range(3):
        await bench.run(bench.rng.randint(30, 200))
        await bench.reset()
        await bench.run(150)

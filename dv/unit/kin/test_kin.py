"""Unit tests of om_kin: the key port's ready decision, uRPF pairs, result credits, forced bubbles and tokens.

The model follows the Latency and rate and Write slots sections of the specification and its pair rules for
keys with uRPF. A key with uRPF takes its destination slot in the accept cycle and its source slot in the next
cycle, in which the key port and the token slot are closed. The ready of a cycle is decided in the cycle before
from the second slot, the enables, the free credits counting the key that cycle may take (one per key, pair or
not), and the bubble due after a run of max(BUBBLE - 1, 1) lookup slots while a write waits. Inputs change in
the middle of the cycle, so a ready that followed tvalid within the cycle would be seen by the bound checker.

A key may also ask for classification. Its destination half carries the request to stage 1 when ACL_CTRL.ENABLE
is 1 in its stage-0 cycle, with the ACL number, the normalized source, the protocol and both ports; a source half
never carries it. These fields come from a generator of their own, so the traffic of each seed is unchanged.

Each cycle is logged as one letter: K a key without uRPF admitted, P a pair's first half, S its second half,
s, d, c or b a key refused for the second slot, disabled, credits or bubble, a dot a cycle with no key offered.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from tb.defs import OM

CLOCK_PS = 2500
CREDITS = OM["OM_RESULT_CREDITS"]
TOKEN_MASK_BITS = OM["OM_TOK_MASK_BITS"]
CAUSE_LETTER = {"second": "s", "disabled": "d", "credit": "c", "bubble": "b"}


def normalize(address, family):
    return (address & 0xFFFFFFFF) << 96 if family == OM["OM_FAMILY_IPV4"] else address


def bin_bits(key, width):
    return key >> (128 - width)


def run_bound(limit):
    """Longest run of lookup slots while something waits."""
    return max(limit, 2)


class KinModel:
    def __init__(self):
        self.credits = CREDITS
        self.run = 0
        self.ready = 0
        self.second = 0
        self.cause = "disabled"

    def step(self, s):
        """One cycle with inputs s; returns what the cycle must show."""
        admit = int(bool(s["tvalid"] and self.ready))
        slot = int(bool(admit or self.second))
        shown = {"tready": self.ready, "tok_ready": int(not slot), "admit": admit, "second": self.second,
                 "slot": slot, "stall": self.cause if s["tvalid"] and not self.ready else None}
        assert not (admit and self.credits == 0)
        self.credits += s["credit_return"] - admit
        assert 0 <= self.credits <= CREDITS, "the bench returned more credits than it took"
        self.run = min(self.run + 1, 63) if slot else 0
        pair = admit and s["urpf"]
        enabled = s["lookup_en"] and s["init_done"]
        bubble = s["write_waiting"] and self.run >= max(s["bubble_limit"] - 1, 1)
        if pair:
            self.ready, self.cause = 0, "second"
        else:
            self.ready = int(bool(enabled and self.credits > 0 and not bubble))
            self.cause = "disabled" if not enabled else "credit" if self.credits == 0 else "bubble"
        self.second = int(bool(pair))
        return shown


class KinBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        # flow hashes come from a generator of their own, so the traffic of each seed is as before
        self.hash_rng = random.Random(seed + 1)
        self.acl_rng = random.Random(seed + 2)
        self.model = KinModel()
        self.outstanding = 0
        self.stage0 = None
        self.stage1 = None
        self.pending = None
        self.queue = []
        self.letters = []
        self.widths = (16, 23)
        self.wait_run = 0
        self.wait_run_max = 0
        self.counts = {"admit": 0, "pair": 0, "token": 0, "second": 0, "credit": 0, "bubble": 0, "disabled": 0,
                       "full": 0, "source_s1": 0, "classified": 0, "unclassified": 0}
        self.settings = {"lookup_en": 1, "init_done": 1, "bubble_limit": 63, "key_rate": 0.8, "urpf_rate": 0.0,
                         "token_rate": 0.3, "waiting_rate": 0.0, "return_rate": 0.7, "hold_returns": False,
                         "classify_rate": 0.5, "acl_enable_rate": 0.8}

    async def reset(self):
        """Reset from the middle of a cycle; returns just after a falling edge with the reset released."""
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("s_key_tvalid", "s_key_tdata", "kin_lookup_en", "kin_init_done", "kin_write_waiting",
                     "kin_tok_valid", "kin_tok_mask", "kin_credit_return", "kin_acl_enable"):
            getattr(dut, name).value = 0
        dut.kin_bubble_limit.value = 63
        dut.kin_w_ipv4.value, dut.kin_w_ipv6.value = self.widths
        for _ in range(3):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.s_key_tready.value) == 0, "key port open in reset"
            assert int(dut.kin_valid_s1.value) == 0 and int(dut.kin_busy.value) == 0, "lookup left in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model = KinModel()
        self.outstanding = 0
        self.stage0 = self.stage1 = "idle"
        self.pending = None
        self.wait_run = 0

    async def cycle(self, **force):
        """Drive just after a falling edge, check before the rising edge, return after the next falling edge."""
        dut, rng, settings = self.dut, self.rng, self.settings
        s = {
            "tvalid": int(rng.random() < settings["key_rate"]),
            "urpf": int(rng.random() < settings["urpf_rate"]),
            "lookup_en": settings["lookup_en"],
            "init_done": settings["init_done"],
            "bubble_limit": settings["bubble_limit"],
            "write_waiting": int(rng.random() < settings["waiting_rate"]),
            "tok_valid": int(rng.random() < settings["token_rate"]),
            "credit_return": int(self.outstanding > 0 and not settings["hold_returns"]
                                 and rng.random() < settings["return_rate"]),
        }
        s.update(force)
        if self.queue and s["tvalid"]:
            s["urpf"] = self.queue[0]
        assert not s["credit_return"] or self.outstanding > 0
        family = rng.getrandbits(1)
        address, source = rng.getrandbits(128), rng.getrandbits(128)
        tag, vrf, allow = rng.getrandbits(16), rng.getrandbits(12), rng.getrandbits(1)
        flow_hash = self.hash_rng.getrandbits(16)
        acl_rng = self.acl_rng
        classify = int(acl_rng.random() < settings["classify_rate"])
        acl_enable = int(acl_rng.random() < settings["acl_enable_rate"])
        number, proto = acl_rng.getrandbits(6), acl_rng.getrandbits(8)
        sport, dport = acl_rng.getrandbits(16), acl_rng.getrandbits(16)
        mask = rng.randrange(1, 1 << TOKEN_MASK_BITS)
        dut.s_key_tvalid.value = s["tvalid"]
        dut.s_key_tdata.value = (address | tag << 128 | vrf << 144 | family << 156 | s["urpf"] << 157
                                 | allow << 158 | rng.getrandbits(1) << 159 | source << 160
                                 | flow_hash << OM["OM_KEY_HASH_LSB"] | proto << OM["OM_KEY_PROTO_LSB"]
                                 | sport << OM["OM_KEY_SPORT_LSB"] | dport << OM["OM_KEY_DPORT_LSB"]
                                 | number << OM["OM_KEY_ACL_LSB"] | classify << OM["OM_KEY_CLASSIFY_BIT"]
                                 | acl_rng.getrandbits(1) << (OM["OM_KEY_CLASSIFY_BIT"] + 1))
        dut.kin_lookup_en.value = s["lookup_en"]
        dut.kin_init_done.value = s["init_done"]
        dut.kin_bubble_limit.value = s["bubble_limit"]
        dut.kin_write_waiting.value = s["write_waiting"]
        dut.kin_tok_valid.value = s["tok_valid"]
        dut.kin_tok_mask.value = mask
        dut.kin_credit_return.value = s["credit_return"]
        dut.kin_acl_enable.value = acl_enable

        await ReadOnly()
        shown = self.model.step(s)
        stalls = (int(dut.kin_stall_second.value), int(dut.kin_stall_credit.value), int(dut.kin_stall_bubble.value),
                  int(dut.kin_stall_disabled.value))
        got = {
            "tready": int(dut.s_key_tready.value),
            "tok_ready": int(dut.kin_tok_ready.value),
            "stall": {(1, 0, 0, 0): "second", (0, 1, 0, 0): "credit", (0, 0, 1, 0): "bubble",
                      (0, 0, 0, 1): "disabled", (0, 0, 0, 0): None}.get(stalls, "several"),
        }
        for name in got:
            assert got[name] == shown[name], f"{name} is {got[name]}, expected {shown[name]}"
        if self.stage1 is not None:
            self.check_stage1()
        busy = int(bool(shown["second"]) or self.stage0 not in (None, "idle") or self.stage1 not in (None, "idle"))
        assert int(dut.kin_busy.value) == busy, f"kin_busy {int(dut.kin_busy.value)}, expected {busy}"

        # the longest run of lookup slots while something waits, apart from the model
        if s["bubble_limit"] != settings.get("measured_limit"):
            settings["measured_limit"] = s["bubble_limit"]
            self.wait_run = 0
        self.wait_run = self.wait_run + 1 if shown["slot"] and s["write_waiting"] else 0
        assert self.wait_run <= run_bound(s["bubble_limit"]), \
            f"run of {self.wait_run} lookup slots with a write waiting, limit {s['bubble_limit']}"
        self.wait_run_max = max(self.wait_run_max, self.wait_run)

        # what enters stage 0 at this edge; a key's classification is decided by the enable of its stage 0
        token_taken = bool(s["tok_valid"] and shown["tok_ready"])
        self.stage1 = self.stage0
        if self.stage1 not in (None, "idle") and self.stage1[0] == "key" and self.stage1[9] is not None:
            if acl_enable:
                self.counts["classified"] += 1
            else:
                self.stage1 = self.stage1[:9] + (None,)
                self.counts["unclassified"] += 1
        if shown["admit"]:
            urpf = s["urpf"]
            flags_allow = urpf and allow
            acl = (number, normalize(source, family), proto, sport, dport) if classify else None
            self.stage0 = ("key", normalize(address, family), tag, vrf, family, urpf, 0, flags_allow, flow_hash,
                           acl)
            self.pending = (("key", normalize(source, family), tag, vrf, family, 1, 1, flags_allow, None, None)
                            if urpf else None)
            self.outstanding += 1
            self.counts["admit"] += 1
            self.counts["pair"] += urpf
            letter = "P" if urpf else "K"
            if self.queue:
                self.queue.pop(0)
        elif shown["second"]:
            assert self.pending is not None
            self.stage0, self.pending = self.pending, None
            letter = "S"
        elif token_taken:
            self.stage0 = ("token", mask)
            letter = "."
        else:
            self.stage0 = "idle"
            letter = "."
        if token_taken:
            self.counts["token"] += 1
        if shown["stall"]:
            self.counts[shown["stall"]] += 1
            letter = CAUSE_LETTER[shown["stall"]]
        if self.model.credits == 0:
            self.counts["full"] += 1
        self.outstanding -= s["credit_return"]
        self.letters.append(letter)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        return letter, token_taken

    def check_stage1(self):
        dut = self.dut
        item = self.stage1
        valid, mask = int(dut.kin_valid_s1.value), int(dut.kin_tok_mask_s1.value)
        flags = (int(dut.kin_urpf_s1.value), int(dut.kin_source_s1.value), int(dut.kin_allow_default_s1.value))
        classify = int(dut.kin_classify_s1.value)
        if item == "idle" or item[0] == "token" or item[9] is None:
            assert classify == 0, "classify request in stage 1 without a classified key"
        else:
            got = (int(dut.kin_acl_number_s1.value), int(dut.kin_acl_src_s1.value), int(dut.kin_acl_proto_s1.value),
                   int(dut.kin_acl_sport_s1.value), int(dut.kin_acl_dport_s1.value))
            assert classify == 1 and got == item[9], \
                f"stage 1 classification {classify} {[hex(v) for v in got]}, expected {[hex(v) for v in item[9]]}"
        if item == "idle":
            assert valid == 0 and mask == 0 and flags == (0, 0, 0), "stage 1 not empty"
        elif item[0] == "token":
            assert valid == 0 and mask == item[1] and flags == (0, 0, 0), \
                f"stage 1 token {mask:#x}, expected {item[1]:#x}"
        else:
            _, key, tag, vrf, family, urpf, source, allow, flow_hash, _ = item
            width = self.widths[family]
            got = (int(dut.kin_key_s1.value), int(dut.kin_tag_s1.value), int(dut.kin_vrf_s1.value),
                   int(dut.kin_family_s1.value), int(dut.kin_bin_s1.value)) + flags
            expected = (key, tag, vrf, family, bin_bits(key, width), urpf, source, allow)
            # the flow hash of a source half is not used
            if flow_hash is not None:
                got += (int(dut.kin_hash_s1.value),)
                expected += (flow_hash,)
            assert valid == 1 and mask == 0 and got == expected, \
                f"stage 1 {'source' if source else 'key'} {[hex(v) for v in got]}, " \
                f"expected {[hex(v) for v in expected]}"
            self.counts["source_s1"] += source

    async def run(self, cycles, **force):
        for _ in range(cycles):
            await self.cycle(**force)

    async def until_letter(self, wanted, limit=200, **force):
        for _ in range(limit):
            letter, _ = await self.cycle(**force)
            if letter == wanted:
                return
        raise AssertionError(f"no cycle {wanted} within {limit} cycles")

    async def drain(self):
        """Empty stages 0 and 1 and return every credit."""
        while self.outstanding or self.model.second or self.stage0 != "idle" or self.stage1 != "idle":
            await self.cycle(tvalid=0, tok_valid=0, credit_return=int(self.outstanding > 0))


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


def after_bubble(limit, position):
    """Letters from the cycle after a forced bubble, with keys offered every cycle, a write always waiting and
    the only pair offered as the key at run position `position`, up to and including the next bubble. The
    second half shows as s, because a key is offered in it."""
    threshold = max(limit - 1, 1)
    if position > threshold:
        return "K" * threshold + "b" + "Ps" + "K" * max(0, threshold - 2) + "b"
    return "K" * (position - 1) + "Ps" + "K" * max(0, threshold - position - 1) + "b"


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
    """A bubble after BUBBLE - 1 consecutive admissions (BUBBLE >= 2) while a write waits, for several limits."""
    bench = await start(dut, 2)
    bench.settings.update(key_rate=1.0, return_rate=1.0, token_rate=0.5)
    for limit, waiting in ((1, 1.0), (2, 1.0), (5, 0.5), (17, 1.0), (63, 1.0), (63, 0.0), (8, 0.1)):
        bench.settings.update(bubble_limit=limit, waiting_rate=waiting)
        if waiting == 0.0:
            # a bubble decided in the last cycle of the previous phase, with a write waiting, shows in the first
            await bench.run(1)
        before = bench.counts["bubble"]
        await bench.run(300)
        if waiting == 1.0:
            assert bench.counts["bubble"] - before >= 300 // run_bound(limit) - 1, "too few bubbles"
            tail = "".join(bench.letters[-300:])
            period = "K" * max(limit - 1, 1) + "b"
            assert period * (len(tail) // len(period) - 1) in tail, f"limit {limit}: {tail}"
        if waiting == 0.0:
            assert bench.counts["bubble"] == before, "bubble with no write waiting"
    dut._log.info("counts %s", bench.counts)


@cocotb.test()
async def pairs_against_tokens(dut):
    """A token never enters between a pair's halves; it takes the next cycle with no key."""
    bench = await start(dut, 4)
    bench.settings.update(return_rate=1.0)
    await bench.until_letter("K", tvalid=1)
    letter, taken = await bench.cycle(tvalid=1, urpf=1, tok_valid=1)
    assert (letter, taken) == ("P", False)
    letter, taken = await bench.cycle(tvalid=1, tok_valid=1)
    assert (letter, taken) == ("s", False), "key or token taken in the second slot"
    letter, taken = await bench.cycle(tvalid=1, urpf=1, tok_valid=1)
    assert (letter, taken) == ("P", False)
    letter, taken = await bench.cycle(tvalid=0, tok_valid=1)
    assert (letter, taken) == ("S", False), "token taken in the second slot"
    letter, taken = await bench.cycle(tvalid=0, tok_valid=1)
    assert (letter, taken) == (".", True), "token not taken in the gap after a pair"

    # back-to-back pairs with a token always waiting: the token gets only the cycles with no key
    for _ in range(3):
        await bench.cycle(tvalid=0, tok_valid=0)
    for _ in range(10):
        letter, taken = await bench.cycle(tvalid=1, urpf=1, tok_valid=1)
        assert not taken
    await bench.cycle(tvalid=0, tok_valid=1)
    bench.settings.update(key_rate=0.9, urpf_rate=0.5, token_rate=1.0)
    await bench.run(600)
    dut._log.info("counts %s", bench.counts)
    assert bench.counts["pair"] > 120 and bench.counts["second"] > 80 and bench.counts["token"] > 20


@cocotb.test()
async def bubble_against_pairs(dut):
    """A pair at every run position around BUBBLE - 1 with a write always waiting, DR-22 case included:
    BUBBLE 63 with the pair's first half at slot 62 ends the run at slot 63 and the bubble follows."""
    bench = await start(dut, 5)
    bench.settings.update(key_rate=1.0, return_rate=1.0, token_rate=0.5, waiting_rate=1.0)
    for limit in (63, 17, 5, 3, 2, 1):
        bench.settings["bubble_limit"] = limit
        bench.wait_run_max = 0
        threshold = max(limit - 1, 1)
        for position in sorted({p for p in (threshold - 2, threshold - 1, threshold, threshold + 1) if p >= 1}):
            await bench.until_letter("b", tvalid=1, urpf=0)
            expected = after_bubble(limit, position)
            # keys are offered in order and held until accepted, as the stream rules demand
            bench.queue = [0] * (position - 1) + [1] + [0] * 80
            start_at = len(bench.letters)
            await bench.run(len(expected), tvalid=1)
            bench.queue = []
            seen = "".join(bench.letters[start_at:])
            assert seen == expected, f"limit {limit}, pair at slot {position}: {seen}, expected {expected}"
            runs = [len(run) for run in seen.replace("P", "K").replace("s", "K").split("b") if run]
            assert max(runs) <= run_bound(limit), f"limit {limit}: run of {max(runs)} slots"
        dut._log.info("limit %d: longest run with a write waiting %d", limit, bench.wait_run_max)
        assert bench.wait_run_max == run_bound(limit)

    # a write that starts to wait on a pair's first half, after a long run without one
    bench.settings.update(bubble_limit=63, waiting_rate=0.0)
    await bench.run(80, tvalid=1, urpf=0)
    letters = [(await bench.cycle(tvalid=1, urpf=1, write_waiting=1))[0]]
    letters.append((await bench.cycle(tvalid=1, write_waiting=1))[0])
    letters.append((await bench.cycle(tvalid=1, write_waiting=1))[0])
    assert "".join(letters) == "Psb", f"write waiting from a pair's first half: {''.join(letters)}"


@cocotb.test()
async def pairs_with_small_limits(dut):
    """BUBBLE 1 and 2 with pairs and writes always waiting: no run of lookup slots longer than 2."""
    bench = await start(dut, 6)
    bench.settings.update(key_rate=1.0, return_rate=1.0, token_rate=0.5, waiting_rate=1.0, urpf_rate=0.5)
    for limit in (1, 2, 1, 2):
        bench.settings["bubble_limit"] = limit
        bench.wait_run_max = 0
        await bench.run(300)
        assert bench.wait_run_max == 2, f"limit {limit}: longest run {bench.wait_run_max}"
        tail = "".join(bench.letters[-300:])
        assert "Psb" in tail and "Kb" in tail, f"limit {limit}: {tail}"
        for pair in ("KK", "KP", "sK", "sP"):
            assert pair not in tail, f"limit {limit}: {pair} in {tail}"
    dut._log.info("counts %s", bench.counts)


@cocotb.test()
async def last_credit_taken_by_pair(dut):
    """A pair takes one credit; when it takes the last, its second half still enters."""
    bench = await start(dut, 7)
    bench.settings.update(hold_returns=True, token_rate=0.3)
    await bench.until_letter("K", tvalid=1, urpf=0)
    await bench.run(CREDITS - 2, tvalid=1, urpf=0)
    assert bench.model.credits == 1
    seen = "".join([(await bench.cycle(tvalid=1, urpf=1))[0] for _ in range(5)])
    assert seen == "Psccc", f"last credit taken by a pair: {seen}"
    assert bench.model.credits == 0
    seen = "".join([(await bench.cycle(tvalid=1, urpf=1, credit_return=1 if i == 0 else 0))[0]
                    for i in range(4)])
    assert seen == "cPsc", f"one credit returned: {seen}"

    # pairs alone: 64 pairs fill every credit
    await bench.drain()
    bench.settings.update(hold_returns=False)
    await bench.until_letter("P", tvalid=1, urpf=1)
    bench.settings.update(hold_returns=True)
    seen = "".join([(await bench.cycle(tvalid=1, urpf=1))[0] for _ in range(2 * CREDITS + 1)])
    assert seen == "s" + "Ps" * (CREDITS - 1) + "cc", f"pairs up to the last credit: {seen}"
    await bench.drain()
    assert bench.model.credits == CREDITS


@cocotb.test()
async def pair_at_disable(dut):
    """LOOKUP_EN or init done cleared at the accept edge of a pair, or in its accept cycle: the second half
    enters and counts as second slot, the cycles after it as disabled."""
    bench = await start(dut, 8)
    bench.settings.update(return_rate=1.0, token_rate=0.3)
    for name, from_accept in (("lookup_en", False), ("lookup_en", True), ("init_done", False),
                              ("init_done", True)):
        await bench.until_letter("K", tvalid=1, urpf=0)
        drop = {name: 0}
        sources = bench.counts["source_s1"]
        letters = [(await bench.cycle(tvalid=1, urpf=1, **(drop if from_accept else {})))[0]]
        for _ in range(4):
            letters.append((await bench.cycle(tvalid=1, **drop))[0])
        seen = "".join(letters)
        assert seen == "Psddd", f"{name} cleared {'in' if from_accept else 'after'} the accept cycle: {seen}"
        assert bench.counts["source_s1"] == sources + 1, "source half did not reach stage 1"
        letters = [(await bench.cycle(tvalid=1))[0] for _ in range(2)]
        assert letters == ["d", "K"], f"port after re-enable: {letters}"
    dut._log.info("counts %s", bench.counts)


@cocotb.test()
async def random_mix(dut):
    """Random traffic with about half the keys asking for uRPF, tokens, waiting writes, credits and limits."""
    bench = await start(dut, 9)
    rng = bench.rng
    for phase in range(16):
        bench.settings.update(key_rate=rng.choice((0.5, 0.8, 1.0)), urpf_rate=0.5,
                              token_rate=rng.choice((0.0, 0.3, 1.0)), waiting_rate=(0.0, 0.3, 1.0)[phase % 3],
                              return_rate=rng.choice((0.3, 0.7, 1.0)), hold_returns=phase % 5 == 3,
                              bubble_limit=rng.choice((1, 2, 3, 4, 7, 31, 62, 63)),
                              lookup_en=int(phase % 6 != 5))
        await bench.run(250)
    dut._log.info("counts %s", bench.counts)
    for name, least in (("pair", 500), ("second", 200), ("token", 200), ("bubble", 20), ("credit", 20),
                        ("disabled", 20), ("source_s1", 500), ("classified", 500), ("unclassified", 100)):
        assert bench.counts[name] >= least, f"only {bench.counts[name]} {name}"
    assert 0.35 < bench.counts["pair"] / bench.counts["admit"] < 0.65


@cocotb.test()
async def enables_widths_and_reset(dut):
    """Port closed while disabled or before init done; bin widths from 8 to 24; reset in traffic, between a
    pair's halves, and a key offered in the first cycle after reset."""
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
        bench.settings.update(key_rate=0.9, token_rate=0.2, urpf_rate=0.5)
        await bench.run(40)
    for _ in range(3):
        await bench.run(rng.randint(5, 60))
        await bench.reset()
        bench.settings.update(lookup_en=1, init_done=1)
        await bench.run(100)

    # reset in a pair's second slot: both halves are lost, and a pair offered at once enters after a cycle
    for _ in range(3):
        await bench.until_letter("K", tvalid=1, urpf=0)
        letter, _ = await bench.cycle(tvalid=1, urpf=1, tok_valid=1)
        assert letter == "P"
        await bench.reset()
        seen = "".join([(await bench.cycle(tvalid=1, urpf=1, tok_valid=1))[0] for _ in range(4)])
        assert seen == "dPsP", f"after a reset between the halves: {seen}"
        await bench.run(50)

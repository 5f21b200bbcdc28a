"""Unit tests of om_res: resolution of the candidates, the source answer and verdict of keys with uRPF,
the ECMP window and the patching of resolved results, in-order output and result credits.

The model follows the Resolution, Source lookup and ECMP resolution sections of the specification and the
result stream rules: a key whose destination half is at stage 48 is presented at stage 55 when no earlier
result waits, results leave in order, one per key, tdata holds until the transfer, and a credit returns
with every transfer. A key with uRPF sends its source half to stage 48 in the next cycle; its result
carries the source answer and the verdict, judged with the discard range of the cycle in which the source
half is in stage 49. The bench plays the intake: it sends a key only while it holds one of the 64 credits,
and a source half always follows its destination half, without a credit of its own.

The bench also plays om_ecmp. A destination answer with status hit whose index lies in the window of the
cycle in which it is in stage 49 must ask for its group in that cycle, and no other lookup may ask. Five
cycles later the bench answers with poison, an empty group or a member index, and the pushed result must
follow the outcome table of the specification.

The bench plays om_acl as well. About half the keys are classified: in stage 54 of the destination half the
bench raises the classify request with an ACL status and, for a match, a rule number, which must reach bits
111:92 of that key's result and counters 19 to 22. Every other key carries zeros there. The ACL answers come from
a generator of their own, so the traffic of each seed is unchanged.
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
NONE, PASS, FAIL, UNKNOWN = (OM["OM_VERDICT_NONE"], OM["OM_VERDICT_PASS"], OM["OM_VERDICT_FAIL"],
                             OM["OM_VERDICT_UNKNOWN"])
EMPTY = OM["OM_STATUS_EMPTY"]
TO_RESULT = OM["OM_STAGE_RESULT"] - OM["OM_STAGE_WALK_DONE"]
TO_COUNT = TO_RESULT - 1
# the window is compared when the destination half is in stage 49, the discard range when the source
# half is, one cycle later, and the member answer comes in stage 54
TO_WINDOW = OM["OM_STAGE_GROUP_READ"] - OM["OM_STAGE_WALK_DONE"]
TO_RANGE = TO_WINDOW + 1
TO_MEMBER = OM["OM_STAGE_MEMBER_DONE"] - OM["OM_STAGE_WALK_DONE"]
GROUP_BITS = OM["OM_GROUP_NUM_BITS"]
GROUP_MASK = (1 << GROUP_BITS) - 1
BASE_MASK = (1 << OM["OM_WINDOW_BASE_BITS"]) - 1
RESET_RANGE = (OM["OM_DISCARD_LO_RESET"], OM["OM_DISCARD_HI_RESET"])
RESULT_MASK = (1 << OM["OM_RESULT_BITS"]) - 1
COUNT_NAMES = ("lookup", "hit", "miss", "poison", "spt", "urpf_checked", "urpf_fail", "urpf_unknown", "resolved",
               "empty", "acl_classified", "acl_match", "acl_no_match", "acl_poison")
ACL_NONE, ACL_MATCH, ACL_NO_MATCH, ACL_POISON = (OM["OM_ACL_NONE"], OM["OM_ACL_MATCH"], OM["OM_ACL_NO_MATCH"],
                                                 OM["OM_ACL_POISON"])
WINDOW_OFF = (0, 0)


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


def resolved_from(c):
    """Which candidate gives the answer of candidates c that hit."""
    if c["bin_hit"]:
        best = None
        for engine in range(ENGINES):
            if c["eng_hit"][engine] and (best is None or c["eng_len"][engine] > best):
                best = c["eng_len"][engine]
        if best is not None and not (c["def_valid"] and c["def_len"] > best):
            return "eng"
        if c["def_valid"]:
            return "def"
    elif c["spt_hit"]:
        return "spt"
    return "vdef"


def in_window(status, result, window):
    """Whether a destination answer asks for its group under the window (enable, base)."""
    enable, base = window
    return bool(enable) and status == HIT and result >> GROUP_BITS == base


def patched(status, length, result, outcome):
    """Return (status, length, result, resolved, group) after om_ecmp's outcome (kind, member, group)."""
    if outcome is None:
        return status, length, result, 0, 0
    kind, member, group = outcome
    if kind == "poison":
        return POISON, 0, 0, 0, 0
    if kind == "empty":
        return EMPTY, length, 0, 0, group
    return status, length, member, 1, group


def verdict(status, length, result, allow_default, discard):
    """The loose check of a source answer against the discard range (lo, hi)."""
    lo, hi = discard
    if status == POISON:
        return UNKNOWN
    if status == HIT and not lo <= result <= hi and (length > 0 or allow_default):
        return PASS
    return FAIL


def empty_candidates(tag=0):
    return {
        "tag": tag,
        "eng_hit": [0] * ENGINES,
        "eng_len": [0] * ENGINES,
        "eng_result": [0] * ENGINES,
        "eng_poison": [0] * ENGINES,
        "bin_hit": 0,
        "dir_poison": 0,
        "def_valid": 0,
        "def_len": 0,
        "def_result": 0,
        "spt_hit": 0,
        "spt_len": 0,
        "spt_result": 0,
        "vdef_valid": 0,
        "vdef_result": 0,
        "vdef_poison": 0,
    }


def random_result(rng, small, near=None):
    # small indices make hits in a small discard range likely, and indices near the window bases given
    # make group routes likely
    if near and rng.random() < 0.6:
        base = rng.choice(near) << GROUP_BITS
        return rng.choice((base, base + GROUP_MASK, base - 1, base + GROUP_MASK + 1,
                           base + rng.randrange(GROUP_MASK + 1))) & RESULT_MASK
    return rng.randrange(64) if small and rng.random() < 0.5 else rng.getrandbits(20)


def random_candidates(rng, poison_rate, small=False, near=None):
    lengths = (0, 8, 16, 24, 32, 48, 64, 96, 128)
    return {
        "tag": rng.getrandbits(16),
        "eng_hit": [int(rng.random() < 0.4) for _ in range(ENGINES)],
        "eng_len": [rng.choice(lengths) for _ in range(ENGINES)],
        "eng_result": [random_result(rng, small, near) for _ in range(ENGINES)],
        "eng_poison": [int(rng.random() < poison_rate) for _ in range(ENGINES)],
        "bin_hit": int(rng.random() < 0.6),
        "dir_poison": int(rng.random() < poison_rate),
        "def_valid": int(rng.random() < 0.5),
        "def_len": rng.choice(lengths),
        "def_result": random_result(rng, small, near),
        "spt_hit": int(rng.random() < 0.5),
        "spt_len": rng.randint(1, 24),
        "spt_result": random_result(rng, small, near),
        "vdef_valid": int(rng.random() < 0.5),
        "vdef_result": random_result(rng, small, near),
        "vdef_poison": int(rng.random() < poison_rate),
    }


def random_window(rng, bases):
    roll = rng.random()
    if roll < 0.15:
        return 0, rng.choice(bases)
    return 1, rng.choice(bases)


def random_range(rng):
    roll = rng.random()
    if roll < 0.1:
        return RESET_RANGE
    if roll < 0.15:
        return 0, RESULT_MASK
    lo, hi = rng.randrange(64), rng.randrange(64)
    return (lo, hi) if rng.random() < 0.8 else (hi, lo)


class Key:
    """A key as the bench sent it: its destination candidates and, with uRPF, its source half."""

    def __init__(self, dest, source, allow_default, sent):
        self.dest = dest
        self.source = source
        self.allow_default = allow_default
        self.sent = sent
        self.answered = None
        # om_ecmp's outcome (kind, member, group) once the destination half has asked
        self.ecmp = None
        # om_acl's answer (status, rule) of a classified key
        self.acl = None

    def answer(self, ranges):
        """Return (result word, destination status, from short-prefix table, verdict)."""
        if self.answered is None:
            self.answered = self.judge(ranges)
        return self.answered

    def judge(self, ranges):
        status, length, result, from_spt = resolve(self.dest)
        status, length, result, resolved, group = patched(status, length, result, self.ecmp)
        from_spt = from_spt and status in (HIT, EMPTY)
        word = (result | length << 20 | status << 28 | resolved << 30 | self.dest["tag"] << 32
                | group << 80)
        judged = NONE
        if self.source is not None:
            source_status, source_length, source_result, _ = resolve(self.source)
            judged = verdict(source_status, source_length, source_result, self.allow_default,
                             ranges[self.sent + TO_RANGE])
            word |= source_result << 48 | source_length << 68 | source_status << 76 | judged << 78
        if self.acl is not None:
            word |= self.acl[0] << OM["OM_RES_ACL_STATUS_LSB"] | self.acl[1] << OM["OM_RES_RULE_LSB"]
        return word, status, from_spt, judged, resolved


class ResBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.acl_rng = random.Random(seed + 1)
        self.cycle_number = 0
        self.clear()
        self.ranges = {}
        self.discard = RESET_RANGE
        self.window = WINDOW_OFF
        self.windows_seen = {}
        self.script = deque()
        self.outcomes = deque()
        self.settings = {"lookup_rate": 0.8, "ready_rate": 1.0, "poison_rate": 0.02, "urpf_rate": 0.0,
                         "range_rate": 0.0, "small_results": False, "window_rate": 0.0, "window_bases": None,
                         "group_poison_rate": 0.1, "group_empty_rate": 0.1, "classify_rate": 0.5}
        self.stats = {"sent": 0, "taken": 0, "late": 0, "credit_wait": 0, "spt": 0, "ties": 0, "pairs": 0,
                      "back_to_back": 0, "last_credit_pair": 0, "pair_behind_stall": 0, "pass": 0, "fail": 0,
                      "unknown": 0, "source_poison": 0, "dest_poison_checked": 0, "discarded": 0, "asked": 0,
                      "resolved": 0, "group_poison": 0, "group_empty": 0, "source_in_window": 0,
                      "edge_outside": 0, "unresolved_in_window": 0, "window_changed_after": 0,
                      "resolved_from": {"eng": 0, "def": 0, "spt": 0, "vdef": 0},
                      "acl": {ACL_MATCH: 0, ACL_NO_MATCH: 0, ACL_POISON: 0}}

    def clear(self):
        self.pending = deque()
        self.counted = deque()
        self.credits = CREDITS
        self.shown = None
        self.second = None
        self.last_was_second = False
        # what is in stage 49 this cycle: ("dest", key), ("source", key) or None
        self.stage48 = None
        self.stage49 = None
        self.answers = {}
        self.acl_answers = {}

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.drive(None)
        self.drive_member(None)
        self.drive_acl(None)
        dut.res_ecmp_enable.value, dut.res_ecmp_base.value = self.window
        dut.m_res_tready.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.m_res_tvalid.value) == 0, "result valid in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.clear()

    def drive(self, c, urpf=None, source=None, allow_default=None):
        dut, rng = self.dut, self.rng
        dut.res_valid_s48.value = int(c is not None)
        c = c or random_candidates(rng, 0.5)
        dut.res_tag_s48.value = c["tag"]
        dut.res_eng_hit_s48.value = sum(bit << e for e, bit in enumerate(c["eng_hit"]))
        dut.res_eng_len_s48.value = sum(value << (8 * e) for e, value in enumerate(c["eng_len"]))
        dut.res_eng_result_s48.value = sum(value << (20 * e) for e, value in enumerate(c["eng_result"]))
        dut.res_eng_poison_s48.value = sum(bit << e for e, bit in enumerate(c["eng_poison"]))
        for name in ("bin_hit", "dir_poison", "def_valid", "def_len", "def_result", "spt_hit", "spt_len",
                     "spt_result", "vdef_valid", "vdef_result", "vdef_poison"):
            getattr(dut, f"res_{name}_s48").value = c[name]
        # flags of an idle stage are random and must be ignored
        dut.res_urpf_s48.value = rng.getrandbits(1) if urpf is None else urpf
        dut.res_source_s48.value = rng.getrandbits(1) if source is None else source
        dut.res_allow_default_s48.value = rng.getrandbits(1) if allow_default is None else allow_default

    def drive_member(self, outcome):
        """om_ecmp's answer in stage 54; its fields are random when no answer is due and must be ignored."""
        dut, rng = self.dut, self.rng
        dut.res_ecmp_valid_s54.value = int(outcome is not None)
        if outcome is None:
            kind, member = rng.choice(("poison", "empty", "member")), rng.getrandbits(20)
        else:
            kind, member, _ = outcome
        dut.res_ecmp_poison_s54.value = int(kind == "poison")
        dut.res_ecmp_empty_s54.value = int(kind == "empty")
        dut.res_ecmp_member_s54.value = member

    def drive_acl(self, answer):
        """om_acl's answer in stage 54, status 0 and rule 0 when no classified key is there."""
        dut = self.dut
        status, rule = answer if answer is not None else (ACL_NONE, 0)
        dut.res_acl_classify_s54.value = int(answer is not None)
        dut.res_acl_status_s54.value = status
        dut.res_acl_rule_s54.value = rule

    def choose_outcome(self, group):
        rng, settings = self.rng, self.settings
        if self.outcomes:
            kind = self.outcomes.popleft()
        else:
            roll = rng.random()
            kind = ("poison" if roll < settings["group_poison_rate"] else
                    "empty" if roll < settings["group_poison_rate"] + settings["group_empty_rate"] else "member")
        return kind, rng.getrandbits(20), group

    def check_window(self, now):
        """Check the group request of what is in stage 49 against the window of this cycle."""
        dut = self.dut
        asked = int(dut.res_ecmp_lookup_s49.value)
        expected = 0
        entry = self.stage49
        if entry is not None:
            kind, key = entry
            half = key.dest if kind == "dest" else key.source
            status, _, result, _ = resolve(half)
            window_hit = in_window(status, result, self.window)
            if kind == "dest":
                expected = int(window_hit)
                if expected:
                    group = int(dut.res_ecmp_group_s49.value)
                    assert group == result & GROUP_MASK, \
                        f"cycle {now}: group {group:#x} asked for result {result:#x}"
                    key.ecmp = self.choose_outcome(group)
                    self.answers[now + TO_MEMBER - TO_WINDOW] = key.ecmp
                    self.stats["asked"] += 1
                    if self.windows_seen.get(now - 1) not in (None, self.window):
                        self.stats["window_changed_after"] += 1
                    self.stats["resolved_from"][resolved_from(key.dest)] += 1
                elif self.window[0] and status == HIT and (result >> GROUP_BITS) in (
                        (self.window[1] - 1) & BASE_MASK, (self.window[1] + 1) & BASE_MASK):
                    self.stats["edge_outside"] += 1
                elif status != HIT and self.window[0] and self.window[1] == 0:
                    self.stats["unresolved_in_window"] += 1
            else:
                self.stats["source_in_window"] += int(window_hit)
        assert asked == expected, f"cycle {now}: group request {asked}, expected {expected} for {entry}"

    def next_key(self):
        """The key to send this cycle, from the script or drawn at random, or None."""
        rng, settings = self.rng, self.settings
        if self.script:
            if self.script[0] is None:
                self.script.popleft()
                return None
            if not self.credits:
                self.stats["credit_wait"] += 1
                return None
            return self.script.popleft()
        if rng.random() >= settings["lookup_rate"]:
            return None
        if not self.credits:
            self.stats["credit_wait"] += 1
            return None
        small, near = settings["small_results"], settings["window_bases"]
        dest = random_candidates(rng, settings["poison_rate"], small, near)
        if rng.random() < settings["urpf_rate"]:
            return dest, random_candidates(rng, settings["poison_rate"], small, near), rng.getrandbits(1)
        return dest, None, rng.getrandbits(1)

    async def cycle(self):
        dut, rng, settings = self.dut, self.rng, self.settings
        now = self.cycle_number
        await FallingEdge(dut.clk)
        if rng.random() < settings["range_rate"]:
            self.discard = random_range(rng)
        self.ranges[now] = self.discard
        dut.res_discard_lo.value, dut.res_discard_hi.value = self.discard
        if rng.random() < settings["window_rate"]:
            self.window = random_window(rng, settings["window_bases"] or [0])
        self.windows_seen[now] = self.window
        dut.res_ecmp_enable.value, dut.res_ecmp_base.value = self.window
        self.drive_member(self.answers.pop(now, None))
        self.drive_acl(self.acl_answers.pop(now, None))
        self.stage49, self.stage48 = self.stage48, None

        key = None
        if self.second is not None:
            # the source half, with a tag of its own that must not reach the result
            pair = self.second
            self.drive(pair.source, urpf=1, source=1, allow_default=pair.allow_default)
            self.stage48 = ("source", pair)
            self.second = None
            self.last_was_second = True
        else:
            chosen = self.next_key()
            if chosen is not None:
                dest, source, allow_default = chosen
                key = Key(dest, source, allow_default, now)
                if self.acl_rng.random() < settings["classify_rate"]:
                    acl_status = self.acl_rng.choice((ACL_MATCH, ACL_MATCH, ACL_NO_MATCH, ACL_POISON))
                    key.acl = (acl_status, self.acl_rng.getrandbits(16) if acl_status == ACL_MATCH else 0)
                    self.acl_answers[now + TO_MEMBER] = key.acl
                    self.stats["acl"][acl_status] += 1
                self.credits -= 1
                self.stage48 = ("dest", key)
                urpf = int(source is not None)
                # allow_default of a key without uRPF is ignored, so it is driven at random
                self.drive(dest, urpf=urpf, source=0, allow_default=allow_default)
                self.stats["sent"] += 1
                if urpf:
                    self.second = key
                    self.stats["pairs"] += 1
                    self.stats["back_to_back"] += int(self.last_was_second)
                    self.stats["last_credit_pair"] += int(self.credits == 0)
                    self.stats["pair_behind_stall"] += int(bool(self.pending) and self.pending[0][0] < now)
                status = resolve(dest)[0]
                self.stats["spt"] += resolve(dest)[3]
                hits = [dest["eng_len"][e] for e in range(ENGINES) if dest["eng_hit"][e]]
                self.stats["ties"] += int(len(hits) != len(set(hits)))
                self.pending.append((now + TO_RESULT, key))
                self.counted.append((now + TO_COUNT, key))
                if urpf:
                    self.stats["source_poison"] += int(resolve(source)[0] == POISON)
                    self.stats["dest_poison_checked"] += int(status == POISON)
            else:
                self.drive(None)
            self.last_was_second = False
        ready = int(rng.random() < settings["ready_rate"])
        dut.m_res_tready.value = ready

        await ReadOnly()
        self.check_window(now)
        empty = len(self.pending) == int(key is not None)
        assert int(dut.res_empty.value) == int(empty), f"cycle {now}: res_empty {int(dut.res_empty.value)}"
        tvalid = int(dut.m_res_tvalid.value)
        tdata = int(dut.m_res_tdata.value) if tvalid else 0
        due = bool(self.pending) and self.pending[0][0] <= now
        assert tvalid == int(due), f"cycle {now}: tvalid {tvalid}, a result due {due}"
        if tvalid:
            expected = self.pending[0][1].answer(self.ranges)[0]
            assert tdata == expected, f"cycle {now}: result {tdata:#022x}, expected {expected:#022x}"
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

        strobes = tuple(int(getattr(dut, "res_cnt_" + name).value) for name in COUNT_NAMES)
        if self.counted and self.counted[0][0] == now:
            _, counted = self.counted.popleft()
            _, status, from_spt, judged, resolved = counted.answer(self.ranges)
            checked = int(judged != NONE)
            acl_status = counted.acl[0] if counted.acl is not None else ACL_NONE
            expected = (1, int(status == HIT), int(status == MISS), int(status == POISON), int(from_spt), checked,
                        int(judged == FAIL), int(judged == UNKNOWN), resolved, int(status == EMPTY),
                        int(acl_status != ACL_NONE), int(acl_status == ACL_MATCH), int(acl_status == ACL_NO_MATCH),
                        int(acl_status == ACL_POISON))
            if counted.ecmp is not None:
                self.stats[{"poison": "group_poison", "empty": "group_empty", "member": "resolved"}[
                    counted.ecmp[0]]] += 1
            if checked:
                self.stats[{PASS: "pass", FAIL: "fail", UNKNOWN: "unknown"}[judged]] += 1
                source_status, _, source_result, _ = resolve(counted.source)
                lo, hi = self.ranges[now]
                self.stats["discarded"] += int(source_status == HIT and lo <= source_result <= hi)
        else:
            expected = (0,) * len(COUNT_NAMES)
        assert strobes == expected, f"cycle {now}: count strobes {strobes}, expected {expected}"
        await RisingEdge(dut.clk)
        self.cycle_number += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def drain(self):
        self.settings.update(lookup_rate=0.0, ready_rate=1.0)
        while self.script:
            await self.cycle()
        await self.run(2 * CREDITS + 10)
        assert not self.pending and self.credits == CREDITS, f"{len(self.pending)} results never left"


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


def source_hit(length, result, tag=0):
    """Source candidates that resolve to one engine's hit."""
    c = empty_candidates(tag)
    c["bin_hit"] = 1
    c["eng_hit"][2] = 1
    c["eng_len"][2] = length
    c["eng_result"][2] = result
    return c


def source_vdef_only(result):
    c = empty_candidates()
    c["vdef_valid"] = 1
    c["vdef_result"] = result
    return c


def dest_hit(tag):
    c = source_hit(24, 0x12345, tag)
    c["eng_hit"][1] = 1
    c["eng_len"][1] = 16
    c["eng_result"][1] = 0x54321
    return c


@cocotb.test()
async def resolution_on_time(dut):
    """With the sink always ready every result leaves exactly seven cycles after stage 48."""
    bench = await start(dut, 1)
    await bench.run(3000)
    bench.settings["lookup_rate"] = 0.0
    await bench.run(10)
    dut._log.info("stats %s", bench.stats)
    assert bench.stats["late"] == 0 and bench.stats["sent"] == bench.stats["taken"]
    assert bench.stats["spt"] > 50 and bench.stats["ties"] > 50
    assert min(bench.stats["acl"].values()) > 100, "too few ACL answers of some status"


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
    assert min(bench.stats["acl"].values()) > 50, "too few ACL answers of some status under backpressure"


@cocotb.test()
async def verdicts(dut):
    """Each row of the verdict table, the discard range at both ends, just outside, a single index, all
    indices and empty, with and without ALLOW_DEFAULT, and poison on either half."""
    bench = await start(dut, 4)
    tag = 0x100
    cases = []

    def case(source, allow_default, discard, expected, dest=None):
        nonlocal tag
        tag += 1
        cases.append((dest or dest_hit(tag), source, allow_default, discard, expected))

    in_range = (0x1000, 0x1FFF)
    for allow_default in (0, 1):
        # hits above /0
        case(source_hit(24, 0x0FFF), allow_default, in_range, PASS)
        case(source_hit(24, 0x1000), allow_default, in_range, FAIL)
        case(source_hit(128, 0x1800), allow_default, in_range, FAIL)
        case(source_hit(1, 0x1FFF), allow_default, in_range, FAIL)
        case(source_hit(32, 0x2000), allow_default, in_range, PASS)
        # the VRF default alone
        case(source_vdef_only(0x0FFF), allow_default, in_range, PASS if allow_default else FAIL)
        case(source_vdef_only(0x1000), allow_default, in_range, FAIL)
        case(source_vdef_only(0x1FFF), allow_default, in_range, FAIL)
        case(source_vdef_only(0x2000), allow_default, in_range, PASS if allow_default else FAIL)
        # an engine's hit of length 0 counts as the default
        case(source_hit(0, 0x2000), allow_default, in_range, PASS if allow_default else FAIL)
        # miss
        case(empty_candidates(), allow_default, in_range, FAIL)
        case(empty_candidates(), allow_default, RESET_RANGE, FAIL)
        # empty range after reset, and empty with first above last
        for result in (0, 1, 0x1000, RESULT_MASK):
            case(source_hit(16, result), allow_default, RESET_RANGE, PASS)
        case(source_vdef_only(0), allow_default, RESET_RANGE, PASS if allow_default else FAIL)
        case(source_hit(16, 0x1000), allow_default, (0x1001, 0x1000), PASS)
        # a single index, and every index
        case(source_hit(16, 0x5555), allow_default, (0x5555, 0x5555), FAIL)
        case(source_hit(16, 0x5556), allow_default, (0x5555, 0x5555), PASS)
        case(source_hit(16, 0x5554), allow_default, (0x5555, 0x5555), PASS)
        case(source_hit(16, 0), allow_default, (0, RESULT_MASK), FAIL)
        case(source_hit(16, RESULT_MASK), allow_default, (0, RESULT_MASK), FAIL)
        case(source_vdef_only(RESULT_MASK), allow_default, (0, RESULT_MASK), FAIL)
        # the short-prefix table and the bin default answer the source too
        spt = empty_candidates()
        spt.update(spt_hit=1, spt_len=12, spt_result=0x1234)
        case(spt, allow_default, in_range, FAIL)
        case(spt, allow_default, RESET_RANGE, PASS)
        bin_default = empty_candidates()
        bin_default.update(bin_hit=1, def_valid=1, def_len=20, def_result=0x3000)
        case(bin_default, allow_default, in_range, PASS)
        # poison of the source half: unknown, whatever the range, and the destination answer stands
        poisoned = source_hit(24, 0x1800)
        poisoned["eng_poison"][0] = 1
        case(poisoned, allow_default, in_range, UNKNOWN)
        poisoned = source_vdef_only(0x10)
        poisoned["vdef_poison"] = 1
        case(poisoned, allow_default, RESET_RANGE, UNKNOWN)
        poisoned = empty_candidates()
        poisoned["dir_poison"] = 1
        case(poisoned, allow_default, RESET_RANGE, UNKNOWN)
        # poison of the destination half: the verdict comes from the source
        dest = dest_hit(0)
        dest["dir_poison"] = 1
        case(source_hit(24, 0x0FFF), allow_default, in_range, PASS, dest)
        case(source_hit(24, 0x1000), allow_default, in_range, FAIL, dest)
        dest = dest_hit(0)
        dest["eng_poison"][3] = 1
        case(source_vdef_only(0x2000), allow_default, in_range, PASS if allow_default else FAIL, dest)

    # one key a time, with the range held from its send to its count
    bench.settings["lookup_rate"] = 0.0
    for dest, source, allow_default, discard, expected in cases:
        bench.discard = discard
        bench.script.extend([(dest, source, allow_default), None, None, None])
        while bench.script:
            await bench.cycle()
        await bench.run(TO_RESULT)
        assert not bench.pending
        judged = Key(dest, source, allow_default, 0).judge({TO_RANGE: discard})[3]
        assert judged == expected, f"model verdict {judged} for {source}, table says {expected}"
    # the same cases back to back as pairs
    for dest, source, allow_default, _, _ in cases:
        bench.script.append((dest, source, allow_default))
    bench.settings["range_rate"] = 0.3
    await bench.drain()
    dut._log.info("stats %s", bench.stats)
    assert bench.stats["late"] == 0 and bench.stats["back_to_back"] >= len(cases) - 1
    assert min(bench.stats[name] for name in ("pass", "fail", "unknown", "dest_poison_checked")) > 0


@cocotb.test()
async def discard_range_each_cycle(dut):
    """The range changes in every cycle, so a verdict judged with the range of any cycle but the one
    in which the source half is in stage 49 would differ."""
    bench = await start(dut, 5)
    bench.settings.update(urpf_rate=0.7, range_rate=1.0, small_results=True, poison_rate=0.01)
    await bench.run(3000)
    await bench.drain()
    dut._log.info("stats %s", bench.stats)
    assert bench.stats["late"] == 0 and bench.stats["pairs"] > 1000
    assert bench.stats["discarded"] > 50 and bench.stats["pass"] > 200


@cocotb.test()
async def pairs_back_to_back_and_mixed(dut):
    """Every key with uRPF at full rate, then keys with and without uRPF mixed at random."""
    bench = await start(dut, 6)
    bench.settings.update(lookup_rate=1.0, urpf_rate=1.0, range_rate=0.05, small_results=True, poison_rate=0.03)
    await bench.run(1500)
    assert bench.stats["back_to_back"] > 600
    bench.settings.update(lookup_rate=0.9, urpf_rate=0.5)
    await bench.run(2500)
    await bench.drain()
    dut._log.info("stats %s", bench.stats)
    assert bench.stats["late"] == 0 and bench.stats["sent"] == bench.stats["taken"]
    assert bench.stats["source_poison"] > 20 and bench.stats["dest_poison_checked"] > 20
    assert min(bench.stats[name] for name in ("pass", "fail", "unknown", "discarded")) > 20


@cocotb.test()
async def backpressure_with_pairs(dut):
    """A stalled sink fills every result slot while pairs arrive; the last credit goes to a pair, the
    source half still follows, and nothing is lost or reordered."""
    bench = await start(dut, 7)
    bench.settings.update(urpf_rate=0.5, range_rate=0.1, small_results=True)
    for ready_rate, cycles in ((0.5, 400), (0.0, 150), (1.0, 100), (0.1, 600), (0.9, 300), (0.0, 100),
                               (1.0, 200), (0.2, 800)):
        bench.settings["ready_rate"] = ready_rate
        await bench.run(cycles)
    # the last free credit taken by a pair, directed
    bench.settings.update(ready_rate=0.0, lookup_rate=0.0)
    await bench.run(10)
    while bench.credits > 1:
        bench.script.append((random_candidates(bench.rng, 0.02), None, 0))
        await bench.cycle()
    bench.script.append((dest_hit(0xBEEF), source_hit(24, 7), 1))
    await bench.run(20)
    assert bench.credits == 0
    await bench.drain()
    dut._log.info("stats %s", bench.stats)
    assert bench.stats["sent"] == bench.stats["taken"] and bench.credits == CREDITS
    assert bench.stats["credit_wait"] > 0 and bench.stats["late"] > 0
    assert bench.stats["last_credit_pair"] >= 1 and bench.stats["pair_behind_stall"] > 100


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with results waiting empties the block, also between the halves of a pair; traffic
    resumes at once."""
    bench = await start(dut, 3)
    bench.settings.update(ready_rate=0.3, urpf_rate=0.4, range_rate=0.1, small_results=True, window_rate=0.1,
                          window_bases=[0x21, 0x22])
    for round_number in range(4):
        await bench.run(bench.rng.randint(30, 200))
        if round_number % 2:
            while bench.second is None:
                await bench.cycle()
        await bench.reset()
        await bench.run(150)
    await bench.drain()


def answered_by(kind, result, length=20):
    """Candidates that resolve to one hit of the given kind."""
    c = empty_candidates()
    if kind == "eng":
        c = source_hit(length, result)
    elif kind == "def":
        c.update(bin_hit=1, def_valid=1, def_len=length, def_result=result)
    elif kind == "spt":
        c.update(spt_hit=1, spt_len=min(length, 24), spt_result=result)
    else:
        c.update(vdef_valid=1, vdef_result=result)
    return c


async def run_cases(bench, cases, gap=2):
    """Send (window, dest, source, allow_default) cases one at a time, the window held from send to ask."""
    bench.settings["lookup_rate"] = 0.0
    for window, dest, source, allow_default in cases:
        bench.window = window
        bench.script.extend([(dest, source, allow_default)] + [None] * gap)
        while bench.script:
            await bench.cycle()
    await bench.drain()


@cocotb.test()
async def window_edges(dut):
    """The window at bases 0, 1, 0x7F and 0xFF, enabled and not: indices just below, at the first and last
    of, and just above the window, from each kind of answer; misses and poisoned answers at base 0, which
    carry index 0; source halves in the window, which never ask."""
    bench = await start(dut, 11)
    rng = bench.rng
    cases = []
    kinds = ("eng", "def", "spt", "vdef")
    for base in (0, 1, 0x7F, 0xFF):
        first = base << GROUP_BITS
        for enable in (1, 0):
            window = (enable, base)
            for offset in (-1, 0, 1, GROUP_MASK - 1, GROUP_MASK, GROUP_MASK + 1):
                result = first + offset
                if not 0 <= result <= RESULT_MASK:
                    continue
                for kind in kinds:
                    cases.append((window, answered_by(kind, result), None, rng.getrandbits(1)))
            # a miss and poisoned answers, whose index 0 lies in the window at base 0
            cases.append((window, empty_candidates(), None, 0))
            poisoned = answered_by("eng", first + 5)
            poisoned["eng_poison"][1] = 1
            cases.append((window, poisoned, None, 0))
            poisoned = answered_by("vdef", first + 6)
            poisoned["vdef_poison"] = 1
            cases.append((window, poisoned, None, 0))
            # pairs: a source answer in the window never asks, beside a destination in it or not
            cases.append((window, answered_by("def", first + 7), answered_by("eng", first + 8), 1))
            cases.append((window, answered_by("eng", (first - 1) & RESULT_MASK), answered_by("vdef", first + 9), 0))
            cases.append((window, empty_candidates(), answered_by("spt", first + 10), 1))
    for case in cases:
        case[1]["tag"] = rng.getrandbits(16)
    await run_cases(bench, cases)
    expected = sum(in_window(resolve(dest)[0], resolve(dest)[2], window) for window, dest, _, _ in cases)
    assert bench.stats["asked"] == expected, f"{bench.stats['asked']} group requests, expected {expected}"
    # the same cases back to back
    bench.settings["lookup_rate"] = 0.0
    for window, dest, source, allow_default in cases:
        bench.script.append((dest, source, allow_default))
    bench.settings.update(window_rate=0.3, window_bases=[0, 1, 0x7F, 0xFF])
    await bench.drain()
    dut._log.info("stats %s", bench.stats)
    stats = bench.stats
    assert stats["asked"] > expected and stats["source_in_window"] > 10 and stats["edge_outside"] > 20
    assert stats["unresolved_in_window"] > 5 and min(stats["resolved_from"].values()) > 10
    assert stats["sent"] == stats["taken"] and stats["late"] == 0


@cocotb.test()
async def member_outcomes(dut):
    """Poison, empty group and member answers for each kind of answer, with and without uRPF, the source
    fields and verdict untouched, and the counters with the status that leaves."""
    bench = await start(dut, 12)
    rng = bench.rng
    window = (1, 0x5A)
    first = 0x5A << GROUP_BITS
    cases = []
    for kind in ("eng", "def", "spt", "vdef"):
        for outcome in ("poison", "empty", "member"):
            for pair in (False, True):
                result = first + rng.randrange(GROUP_MASK + 1)
                source = answered_by(rng.choice(("eng", "spt")), first + 1, 16) if pair else None
                bench.outcomes.append(outcome)
                cases.append((window, answered_by(kind, result, rng.choice((0, 8, 20, 24))), source, 1))
    for case in cases:
        case[1]["tag"] = rng.getrandbits(16)
    await run_cases(bench, cases, gap=0)
    assert not bench.outcomes
    stats = bench.stats
    assert stats["group_poison"] == stats["group_empty"] == stats["resolved"] == 8

    # random traffic, the window changing in every cycle, backpressure and pairs
    bench.settings.update(lookup_rate=0.9, urpf_rate=0.4, window_rate=1.0, window_bases=[0x5A, 0x5B],
                          range_rate=0.1, small_results=True, group_poison_rate=0.2, group_empty_rate=0.2)
    for ready_rate, cycles in ((1.0, 3000), (0.3, 800), (0.0, 100), (0.9, 600)):
        bench.settings["ready_rate"] = ready_rate
        await bench.run(cycles)
    await bench.drain()
    dut._log.info("stats %s", stats)
    assert stats["resolved"] > 200 and stats["group_poison"] > 80 and stats["group_empty"] > 80
    assert stats["window_changed_after"] > 100 and stats["source_in_window"] > 50
    assert stats["sent"] == stats["taken"] and stats["credit_wait"] > 0

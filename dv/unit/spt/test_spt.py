"""Unit tests of om_spt: short-prefix longest match, VRF defaults and commits by token.

The reference model below is written from the specification: an entry matches when it is
valid, its VRF and family equal the key's and key positions 0..L-1 equal prefix bits
23..24-L; the longest match wins and equal lengths go to the lower index. The VRF default
is one SECDED codeword per {family, VRF}. Entries and defaults are sampled at stage 5.
"""

from collections import deque

import cocotb
import cocotb.utils
from cocotb.clock import Clock
from cocotb.triggers import First, ReadOnly, RisingEdge, Timer

from model import secded
from tb.full_load import IntakeGaps, ScrubWatch, full_load_policy
from tb.slot_bench import SlotBench

CLOCK_PS = 2500
ENTRIES = 256
VDEF_ENTRIES = 8192
COMMIT_DEPTH = 8
TABLE_SPT, TABLE_VDEF = 0, 1
IDLE, LOOKUP, TOK_SPT, TOK_VDEF = "idle", "lookup", "spt", "vdef"


def spt_entry_data(valid, vrf, family, length, prefix, result):
    return valid | (vrf << 1) | (family << 13) | (length << 14) | (prefix << 19) | (result << 43)


def vdef_data(valid, result):
    return (valid << 20) | result


def vdef_event(raw, index, scrub=0):
    _, single, double, syndrome = secded.decode(raw)
    if not (single or double):
        return None
    return (int(double) << 32) | (scrub << 31) | (syndrome << 20) | index


def repaired(raw):
    data, _, _, _ = secded.decode(raw)
    return secded.encode(data)


class SptModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.entries = [None] * ENTRIES
        self.vdef = [0] * VDEF_ENTRIES
        self.commits = deque()
        self.now = 0
        self.recent = {}

    def write_vdef(self, index, raw):
        # the former value is kept a while, for events of scrub reads made before the write
        self.recent.setdefault(index, []).append((self.now, self.vdef[index]))
        self.vdef[index] = raw

    def values_since(self, index, window):
        return [self.vdef[index]] + [raw for cycle, raw in self.recent.get(index, ()) if self.now - cycle <= window]

    def apply(self, token):
        table, index, data = self.commits.popleft()
        assert table == token, "bench sent a token of the wrong kind"
        if table == TABLE_SPT:
            self.entries[index] = {
                "valid": data & 1, "vrf": (data >> 1) & 0xFFF, "family": (data >> 13) & 1,
                "length": (data >> 14) & 0x1F, "prefix": (data >> 19) & 0xFFFFFF, "result": (data >> 43) & 0xFFFFF,
            }
        else:
            self.write_vdef(index, secded.encode(data & ((1 << 21) - 1)))

    def lookup(self, vrf, family, key):
        best_len, best_result, self.tied = 0, 0, False
        for entry in self.entries:
            if entry is None or not entry["valid"] or entry["vrf"] != vrf or entry["family"] != family:
                continue
            length = entry["length"]
            if all((key >> (23 - p)) & 1 == (entry["prefix"] >> (23 - p)) & 1 for p in range(min(length, 24))):
                if length > best_len:
                    best_len, best_result, self.tied = length, entry["result"], False
                elif length == best_len:
                    self.tied = True
        data, single, double, syndrome = secded.decode(self.vdef[(family << 12) | vrf])
        answer = {
            "hit": int(best_len > 0), "len": best_len, "result": best_result,
            "vdef_valid": int(not double and (data >> 20) & 1), "vdef_result": 0, "vdef_poison": int(double),
            "err": None,
        }
        if answer["vdef_valid"]:
            answer["vdef_result"] = data & 0xFFFFF
        answer["err"] = vdef_event(self.vdef[(family << 12) | vrf], (family << 12) | vrf)
        answer["index"] = (family << 12) | vrf
        return answer


class SptBench(SlotBench):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.model = SptModel()
        self.write_queue = deque()
        self.sent_kinds = deque()
        self.policy = None

    async def reset(self):
        dut = self.dut
        for name in ("spt_valid_s1", "spt_vrf_s1", "spt_family_s1", "spt_key_s1", "spt_tok_spt_s5",
                     "spt_tok_vdef_s5", "spt_wr_valid", "spt_wr_table", "spt_wr_index", "spt_wr_data",
                     "spt_scrub_interval"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await Timer(3 * CLOCK_PS, unit="ps")
        assert int(dut.spt_wr_ready.value) == 0, "commit port ready in reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.reset()
        self.slots.clear()
        self.expected.clear()
        self.write_queue.clear()
        self.sent_kinds.clear()
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.spt_wr_ready.value) == 1 and int(dut.spt_init_done.value) == 0
        started = cocotb.utils.get_sim_time(unit="ps")
        await First(RisingEdge(dut.spt_init_done), Timer((4096 + 8) * CLOCK_PS, unit="ps"))
        assert int(dut.spt_init_done.value) == 1, "sweep did not end"
        dut._log.info("sweep took %d cycles", (cocotb.utils.get_sim_time(unit="ps") - started) // CLOCK_PS)
        await RisingEdge(dut.clk)

    def vdef_handle(self, index):
        return self.dut.g_vdef[index >> 12].u_ram.mem[index & 0xFFF]

    def load_vdef(self, index, raw):
        self.vdef_handle(index).value = raw
        self.model.write_vdef(index, raw)

    async def step(self):
        dut = self.dut
        t = self.cycle
        self.model.now = t
        slot = self.policy(self) if self.policy else (IDLE, None)
        self.slots[t] = slot
        kind, key = slot
        dut.spt_valid_s1.value = int(kind == LOOKUP)
        vrf, family, bits = key if kind == LOOKUP else (self.rng.getrandbits(12), self.rng.getrandbits(1),
                                                        self.rng.getrandbits(24))
        dut.spt_vrf_s1.value = vrf
        dut.spt_family_s1.value = family
        dut.spt_key_s1.value = bits
        older = self.slots.get(t - 4, (IDLE, None))
        dut.spt_tok_spt_s5.value = int(older[0] == TOK_SPT)
        dut.spt_tok_vdef_s5.value = int(older[0] == TOK_VDEF)
        if self.write_queue:
            table, index, data = self.write_queue[0]
            dut.spt_wr_valid.value = 1
            dut.spt_wr_table.value = table
            dut.spt_wr_index.value = index
            dut.spt_wr_data.value = data
        else:
            dut.spt_wr_valid.value = 0
        self.apply_backdoor()

        await ReadOnly()
        seen = {
            "hit": int(dut.spt_hit_s8.value), "len": int(dut.spt_len_s8.value),
            "result": int(dut.spt_result_s8.value), "vdef_valid": int(dut.spt_vdef_valid_s8.value),
            "vdef_result": int(dut.spt_vdef_result_s8.value), "vdef_poison": int(dut.spt_vdef_poison_s8.value),
        }
        err_valid = int(dut.spt_err_valid.value)
        err_info = int(dut.spt_err_info.value)
        ready = int(dut.spt_wr_ready.value)
        waiting = int(dut.spt_write_waiting.value)
        self.last_waiting = waiting
        if self.probe is not None:
            self.probed = self.probe()
        if self.scrub:
            self.check(waiting or not self.model.commits, "write_waiting low with commits queued")
            if int(dut.u_scrub.scrub_hit_now.value) and (int(dut.u_scrub.scrub_inflight_q.value)
                                                          or int(dut.u_scrub.scrub_wb_q.value)):
                self.stats["stale"] += 1
        else:
            self.check(waiting == int(len(self.model.commits) > 0), "write_waiting disagrees with the queue")

        if older[0] == LOOKUP:
            self.expected[t - 4] = self.model.lookup(*older[1])
            self.stats["ties"] += int(self.model.tied and self.expected[t - 4]["hit"])
        elif older[0] == TOK_SPT:
            self.sent_kinds.popleft()
            self.model.apply(TABLE_SPT)
            self.stats["spt_writes"] += 1
        elif older[0] == TOK_VDEF:
            self.sent_kinds.popleft()
            self.model.apply(TABLE_VDEF)
            self.stats["vdef_writes"] += 1
        if self.write_queue and ready:
            self.model.commits.append(self.write_queue.popleft())

        answer = self.expected.pop(t - 7, None)
        if answer is None:
            self.check(not any(seen.values()), f"output without a lookup: {seen}")
            if err_valid:
                self.scrub_event(err_info)
        else:
            self.stats["lookups"] += 1
            self.stats["hits"] += answer["hit"]
            self.stats["vdef"] += answer["vdef_valid"]
            self.stats["poison"] += answer["vdef_poison"]
            want = {name: answer[name] for name in seen}
            self.check(seen == want, f"slot {t - 7} key {self.slots[t - 7][1]}: got {seen}, expected {want}")
            if answer["err"] is None:
                self.check(not err_valid, f"slot {t - 7}: unexpected error event")
            elif self.scrub and not err_valid and not answer["err"] >> 32:
                # the scrubber repaired the word before this lookup read it
                self.stats["repaired_before_lookup"] += 1
                self.model.write_vdef(answer["index"], repaired(self.model.vdef[answer["index"]]))
            else:
                self.stats["errors"] += 1
                self.check(err_valid and err_info == answer["err"],
                           f"slot {t - 7}: event {err_valid}/{err_info:#x}, expected {answer['err']:#x}")
        self.slots.pop(t - 12, None)
        await RisingEdge(dut.clk)
        self.cycle += 1

    def scrub_event(self, info):
        """An event without a lookup comes from the scrubber and matches the word now or shortly before."""
        index = info & ((1 << 20) - 1)
        wanted = [vdef_event(raw, index, scrub=1) for raw in self.model.values_since(index, 64)] \
            if index < VDEF_ENTRIES else []
        self.stats["scrub_ue" if info >> 32 else "scrub_ce"] += 1
        self.check(self.scrub and info in wanted,
                   f"event {info:#x} without a lookup, expected one of {[hex(w) for w in wanted if w]}")

    def token_due(self):
        return len(self.model.commits) > len(self.sent_kinds)

    def token(self):
        """The next token, of the kind of the queue entry it will retire."""
        table = self.model.commits[len(self.sent_kinds)][0]
        kind = TOK_SPT if table == TABLE_SPT else TOK_VDEF
        self.sent_kinds.append(kind)
        return (kind, None)

    async def drain(self):
        saved = self.policy
        self.policy = lambda bench: bench.token() if bench.token_due() else (IDLE, None)
        while self.write_queue or self.model.commits:
            await self.step()
        await self.run(12)
        self.policy = saved


class Traffic:
    """Keys drawn near the entries that the bench has written, plus random ones."""

    def __init__(self, bench, vrfs):
        self.bench = bench
        self.vrfs = vrfs
        self.written = []

    def random_entry(self):
        rng = self.bench.rng
        if self.written and rng.random() < 0.4:
            # nested or equal-length sibling of an earlier entry
            _, vrf, family, length, prefix, _ = rng.choice(self.written)
            length = max(1, min(24, length + rng.choice((-3, -1, 0, 0, 1, 2, 5))))
        else:
            vrf, family, length, prefix = rng.choice(self.vrfs), rng.getrandbits(1), rng.randint(1, 24), \
                rng.getrandbits(24)
        prefix &= ~((1 << (24 - length)) - 1) & 0xFFFFFF
        if rng.random() < 0.5:
            prefix |= rng.getrandbits(24 - length)  # bits below the length are ignored
        valid = int(rng.random() < 0.92)
        entry = (valid, vrf, family, length, prefix, rng.getrandbits(20))
        self.written.append(entry)
        return spt_entry_data(*entry)

    def key(self):
        rng = self.bench.rng
        if self.written and rng.random() < 0.75:
            _, vrf, family, length, prefix, _ = rng.choice(self.written)
            bits = (prefix & ~((1 << (24 - length)) - 1) & 0xFFFFFF) | rng.getrandbits(24 - length)
            pick = rng.random()
            if pick < 0.2:
                bits ^= 1 << rng.randrange(24)
            elif pick < 0.3:
                vrf ^= 1 << rng.randrange(12)
            elif pick < 0.35:
                family ^= 1
            return (vrf, family, bits)
        return (rng.choice(self.vrfs), rng.getrandbits(1), rng.getrandbits(24))


def policy(traffic, lookup_rate=0.85, token_rate=0.4):
    def choose(bench):
        rng = bench.rng
        if bench.token_due() and rng.random() < token_rate:
            return bench.token()
        if rng.random() < lookup_rate:
            return (LOOKUP, traffic.key())
        return (IDLE, None)

    return choose


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    bench = SptBench(dut, seed * 7919 + cocotb.RANDOM_SEED)
    await bench.reset()
    return bench


@cocotb.test()
async def longest_match_and_defaults(dut):
    """Random short prefixes and VRF defaults committed by token while lookups run every cycle."""
    bench = await start(dut, 5)
    traffic = Traffic(bench, vrfs=[0, 7, 4095, 1234])
    bench.policy = policy(traffic)
    rng = bench.rng
    for _ in range(300):
        for _ in range(rng.randrange(1, 5)):
            if rng.random() < 0.75:
                bench.write_queue.append((TABLE_SPT, rng.randrange(ENTRIES), traffic.random_entry()))
            else:
                vrf = rng.choice(traffic.vrfs)
                index = (rng.getrandbits(1) << 12) | vrf
                bench.write_queue.append((TABLE_VDEF, index, vdef_data(int(rng.random() < 0.8),
                                                                       rng.getrandbits(20))))
        await bench.run(rng.randrange(4, 30))
    # every entry rewritten to a nested set at one VRF so that ties and long chains appear
    for index in range(ENTRIES):
        length = 1 + (index % 24)
        bench.write_queue.append((TABLE_SPT, index, spt_entry_data(1, 7, 0, length, 0xA5C3E1 & ~((1 << (24 - length)) - 1),
                                                                   index)))
    await bench.run(2500)
    await bench.drain()
    assert bench.stats["hits"] > 1500 and bench.stats["vdef"] > 500 and bench.stats["spt_writes"] > 500, bench.stats
    assert bench.stats["ties"] > 300, bench.stats
    bench.finish()


@cocotb.test()
async def vdef_ecc(dut):
    """Single and double bit errors in VRF default words, set by backdoor."""
    bench = await start(dut, 9)
    traffic = Traffic(bench, vrfs=[3, 99])
    bench.policy = policy(traffic, token_rate=0.5)
    rng = bench.rng
    for vrf in traffic.vrfs:
        for family in (0, 1):
            bench.load_vdef((family << 12) | vrf, secded.encode(vdef_data(1, rng.getrandbits(20))))
    for _ in range(120):
        vrf, family = rng.choice(traffic.vrfs), rng.getrandbits(1)
        index = (family << 12) | vrf
        bits = rng.sample(range(72), rng.choice((1, 2)))
        mask = sum(1 << bit for bit in bits)
        bench.backdoor.append(lambda index=index, mask=mask: bench.load_vdef(index, bench.model.vdef[index] ^ mask))
        if rng.random() < 0.3:
            bench.write_queue.append((TABLE_VDEF, index ^ (rng.getrandbits(1) << 12),
                                      vdef_data(1, rng.getrandbits(20))))
        await bench.run(rng.randrange(10, 40))
    await bench.drain()
    assert bench.stats["errors"] > 500 and bench.stats["poison"] > 100, bench.stats
    bench.finish()


@cocotb.test()
async def reset_clears_entries(dut):
    """Entries written before a reset in mid-traffic are gone after it; the queue is empty."""
    bench = await start(dut, 13)
    traffic = Traffic(bench, vrfs=[1])
    bench.policy = policy(traffic)
    for index in range(40):
        bench.write_queue.append((TABLE_SPT, index, traffic.random_entry()))
    bench.write_queue.append((TABLE_VDEF, 1, vdef_data(1, 77)))
    await bench.run(300)
    assert bench.stats["hits"] > 50
    await bench.reset()
    await ReadOnly()
    assert int(dut.spt_write_waiting.value) == 0
    await RisingEdge(dut.clk)
    hits_before = bench.stats["hits"]
    vdef_before = bench.stats["vdef"]
    bench.policy = policy(traffic, token_rate=0.0)
    await bench.run(400)
    assert bench.stats["hits"] == hits_before and bench.stats["vdef"] == vdef_before, "state survived reset"
    bench.finish()


@cocotb.test()
async def vdef_scrubbing(dut):
    """The scrubber repairs corrected VRF default words in idle slots, reports every error with the
    scrub flag, leaves uncorrectable words alone and drops a repair that a commit overtook."""
    bench = await start(dut, 17)
    bench.scrub = True
    rng = bench.rng
    traffic = Traffic(bench, vrfs=[5, 6, 4000])
    bench.policy = policy(traffic, lookup_rate=0.3, token_rate=0.6)
    dut.spt_scrub_interval.value = 1

    def inject(index, bits):
        mask = sum(1 << bit for bit in rng.sample(range(72), bits))
        bench.backdoor.append(lambda: bench.load_vdef(index, bench.model.vdef[index] ^ mask))

    for _ in range(300):
        # errors in looked-up words and anywhere else, only into clean words
        vrf = rng.choice(traffic.vrfs) if rng.random() < 0.5 else rng.getrandbits(12)
        index = (rng.getrandbits(1) << 12) | vrf
        if vdef_event(bench.model.vdef[index], index) is None:
            inject(index, 1 if rng.random() < 0.8 else 2)
        # a corrected word just ahead of the scrubber, rewritten by a commit as it passes
        ahead = (int(dut.u_scrub.scrub_scan_q.value) + rng.randrange(1, 4)) % VDEF_ENTRIES
        if vdef_event(bench.model.vdef[ahead], ahead) is None:
            inject(ahead, 1)
            bench.write_queue.append((TABLE_VDEF, ahead, vdef_data(1, rng.getrandbits(20))))
        await bench.run(rng.randrange(3, 12))
    await bench.drain()
    # one full pass from here repairs every word that can be repaired
    start_address = int(dut.u_scrub.scrub_scan_q.value)
    wrapped = False
    last = start_address
    while not (wrapped and int(dut.u_scrub.scrub_scan_q.value) > start_address + 2):
        await bench.step()
        now = int(dut.u_scrub.scrub_scan_q.value)
        wrapped = wrapped or now < last
        last = now
    dut.spt_scrub_interval.value = 0
    await bench.run(12)
    bad = 0
    for index in range(VDEF_ENTRIES):
        expected = bench.model.vdef[index]
        event = vdef_event(expected, index)
        if event is not None and not event >> 32:
            expected = repaired(expected)
        value = bench.vdef_handle(index).value
        if not value.is_resolvable or int(value) != expected:
            bad += 1
            if bad < 5:
                dut._log.error("VRF default %d holds %s, expected %x", index, value, expected)
    assert bad == 0, f"{bad} VRF default words differ after the scrub pass"
    stats = bench.stats
    assert stats["scrub_ce"] > 100 and stats["scrub_ue"] > 10 and stats["stale"] > 5, dict(stats)
    bench.finish()


# --------------------------------------------------------------------- scrubbing at full load
VDEF_STAGE = 5


@cocotb.test()
async def vdef_scrub_at_full_load(dut):
    """Keys every cycle and no update: the bubbles forced for the waiting scrubber give it its slots,
    each access within BUBBLE + 1 + s cycles of its request, the pass within the specified bound,
    planted single-bit errors repaired and the pass reported once."""
    bench = await start(dut, 29)
    bench.scrub = True
    rng = bench.rng
    bubble = 1
    interval = 1
    traffic = Traffic(bench, vrfs=[5, 6, 4000])
    looked_up = {(family << 12) | vrf for vrf in traffic.vrfs for family in (0, 1)}
    planted = {}
    for index in (rng.randrange(VDEF_ENTRIES // 2), rng.randrange(VDEF_ENTRIES // 2, VDEF_ENTRIES - 1),
                  VDEF_ENTRIES - 1):
        if index not in looked_up:
            planted[index] = 1 << rng.randrange(72)
    for index, mask in planted.items():
        bench.load_vdef(index, bench.model.vdef[index] ^ mask)

    gaps = IntakeGaps(bubble)
    bench.policy = full_load_policy(gaps, lambda bench: (LOOKUP, traffic.key()), (IDLE, None))
    bench.probe = lambda: (int(dut.spt_scrub_req.value), int(dut.spt_scrub_grant.value),
                           int(dut.spt_scrub_write.value), int(dut.spt_scrub_addr.value), int(dut.spt_scrub_pass.value))
    dut.spt_scrub_interval.value = interval
    watch = ScrubWatch("vdef", VDEF_STAGE, VDEF_ENTRIES, planted, bubble, interval)
    for _ in range(watch.per_pass + 200):
        await bench.step()
        watch.observe(bench.cycle - 1, *bench.probed)
        if watch.pulses:
            break
    bench.probe = None
    assert watch.pulses == 1, f"no pass reported after {watch.per_pass + 200} cycles"
    watch.check_done()
    dut.spt_scrub_interval.value = 0
    await bench.run(12)
    for index in planted:
        assert int(bench.vdef_handle(index).value) == repaired(bench.model.vdef[index]), index
    dut._log.info("bubbles %d, longest wait %d", len(gaps.decided), watch.longest)
    bench.finish()


# with commits waiting, a scrub access waits for at most this many free stage-5 cycles: the VRF-default
# commits that age it, the entries already queued once the write port closes, and its own
ENTRY_WAIT_SLOTS = 4 + COMMIT_DEPTH + 1


@cocotb.test()
async def entry_stream_beside_vdef_scrub_at_full_load(dut):
    """Keys every cycle and a VRF-default write offered in every cycle, each committed by a token in the next
    cycle without a lookup, so that without the scrub age every free stage-5 cycle would carry a commit.
    Once four commits have passed a waiting scrub access, the write port stays closed until the access is
    made: each access within 13 x (BUBBLE + 1) + s cycles, each write-back within that and 4 cycles more of
    its read, planted errors repaired and every lookup and commit as the model says."""
    bench = await start(dut, 31)
    bench.scrub = True
    rng = bench.rng
    bubble = 3
    interval = 1
    traffic = Traffic(bench, vrfs=[5, 6, 4000])
    looked_up = {(family << 12) | vrf for vrf in traffic.vrfs for family in (0, 1)}
    spare = [index for index in range(256) if index not in looked_up]
    planted = {index: 1 << rng.randrange(72) for index in spare[3:40:12]}
    targets = [index for index in spare[64:] if index not in planted][:48]
    for index, mask in planted.items():
        bench.load_vdef(index, bench.model.vdef[index] ^ mask)
    last_index = max(planted) + 8

    gaps = IntakeGaps(bubble)

    def choose(bench):
        if bench.cycle > 0:
            gaps.decide(bench.cycle - 1, bench.last_waiting)
        if not gaps.gap(bench.cycle, 1):
            return (LOOKUP, traffic.key())
        if bench.token_due():
            return bench.token()
        return (IDLE, None)

    bench.policy = choose
    bench.probe = lambda: (int(dut.spt_scrub_req.value), int(dut.spt_scrub_grant.value),
                           int(dut.spt_scrub_write.value), int(dut.spt_scrub_addr.value),
                           int(dut.spt_wr_ready.value), int(dut.spt_commit_count.value))
    dut.spt_scrub_interval.value = interval
    bound = ENTRY_WAIT_SLOTS * (bubble + 1) + VDEF_STAGE
    pending = None
    longest = 0
    read_at = {}
    fixed = set()
    accesses = 0
    held = 0
    writes_before = bench.stats["vdef_writes"]
    done = False
    for _ in range(bound * (last_index + 4 * len(planted)) + 400):
        if len(bench.write_queue) < 2:
            bench.write_queue.append((TABLE_VDEF, rng.choice(targets), vdef_data(1, rng.getrandbits(20))))
        await bench.step()
        number = bench.cycle - 1
        request, grant, write, address, ready, queued = bench.probed
        held += bool(bench.write_queue) and not ready and queued < COMMIT_DEPTH
        if request and pending is None:
            pending = number
        if not request:
            pending = None
        assert grant or pending is None or number - pending < bound, \
            f"scrub access still waiting after {number - pending} cycles, bound {bound}"
        if grant:
            wait = number - pending
            longest = max(longest, wait)
            assert wait <= bound, f"scrub access waited {wait} cycles, bound {bound}"
            pending = None
            accesses += 1
            if write:
                assert address in planted and address in read_at, f"write-back of VRF default {address}"
                delay = number - read_at[address]
                assert delay <= bound + 4, f"VRF default {address}: write-back {delay} cycles after its read"
                fixed.add(address)
            elif address in planted and address not in fixed:
                read_at[address] = number
            done = not write and address == last_index
        if done:
            break
    bench.probe = None
    writes = bench.stats["vdef_writes"] - writes_before
    assert done, f"the scrubber did not reach VRF default {last_index}"
    assert fixed == set(planted), f"repaired {sorted(fixed)} of {sorted(planted)}"
    assert held > 0, "the write port never held a write back for the scrubber"
    assert writes >= 4 * accesses, f"{writes} VRF-default commits beside {accesses} scrub accesses"
    dut.spt_scrub_interval.value = 0
    await bench.drain()
    for index in planted:
        assert int(bench.vdef_handle(index).value) == repaired(bench.model.vdef[index]), index
    dut._log.info("longest wait %d, %d scrub accesses, %d VRF-default commits, %d cycles with the port held",
                  longest, accesses, writes, held)
    bench.finish()


@cocotb.test()
async def entry_port_after_scrub_turned_off(dut):
    """SCRUB is written to 0 while an aged VRF-default scrub access waits. The read is no longer due, so nothing
    holds the write port: the entry write waiting at the port is taken and lands, and a batch of twice the queue's
    depth follows within a bound. Scrubbing is then turned on again, the scrubber makes its accesses, and entry
    writes still pass."""
    bench = await start(dut, 37)
    bench.scrub = True
    rng = bench.rng
    bubble = 3
    traffic = Traffic(bench, vrfs=[5, 6, 4000])
    looked_up = {(family << 12) | vrf for vrf in traffic.vrfs for family in (0, 1)}
    targets = [index for index in range(64, 512) if index not in looked_up][:48]
    gaps = IntakeGaps(bubble)
    feed = {"on": True}

    def vdef_write():
        return (TABLE_VDEF, rng.choice(targets), vdef_data(1, rng.getrandbits(20)))

    def choose(bench):
        if bench.cycle > 0:
            gaps.decide(bench.cycle - 1, bench.last_waiting)
        if feed["on"] and len(bench.write_queue) < 2:
            bench.write_queue.append(vdef_write())
        if not gaps.gap(bench.cycle, 1):
            return (LOOKUP, traffic.key())
        if bench.token_due():
            return bench.token()
        return (IDLE, None)

    def settled():
        return not bench.write_queue and not bench.model.commits

    bench.policy = choose
    bench.probe = lambda: (int(dut.spt_scrub_req.value), int(dut.spt_scrub_grant.value),
                           int(dut.spt_scrub_write.value), int(dut.spt_scrub_aged.value), int(dut.spt_wr_ready.value))
    dut.spt_scrub_interval.value = 1
    found = False
    for _ in range(4000):
        await bench.step()
        request, grant, write, aged, _ = bench.probed
        if request and aged and not grant and not write:
            found = True
            break
    assert found, "no aged scrub read waited"
    dut.spt_scrub_interval.value = 0
    assert bench.write_queue, "no entry write waited at the port"

    # the waiting write, then a batch of twice the queue's depth, short-prefix entries among them
    feed["on"] = False
    batch = 2 * COMMIT_DEPTH
    for number in range(batch):
        if number % 4 == 3:
            bench.write_queue.append((TABLE_SPT, rng.randrange(ENTRIES), traffic.random_entry()))
        else:
            bench.write_queue.append(vdef_write())
    offered = len(bench.write_queue)
    limit = 16 * (offered + COMMIT_DEPTH) * (bubble + 1)
    closed = 0
    for _ in range(limit):
        if settled():
            break
        await bench.step()
        closed += not bench.probed[4]
    assert settled(), \
        f"write port stalled after scrubbing was turned off: {offered - len(bench.write_queue)} of {offered} " \
        f"writes taken in {limit} cycles, port closed in {closed} of them, {len(bench.model.commits)} still queued"
    await bench.run(12)
    for index in targets:
        assert int(bench.vdef_handle(index).value) == bench.model.vdef[index], f"VRF default {index} did not land"

    # scrubbing on again: accesses are made and entry writes still pass
    feed["on"] = True
    dut.spt_scrub_interval.value = 1
    grants = 0
    writes_before = bench.stats["vdef_writes"]
    for _ in range(64 * (bubble + 1) * 4):
        await bench.step()
        grants += bench.probed[1]
        if grants >= 8 and bench.stats["vdef_writes"] - writes_before >= 2 * COMMIT_DEPTH:
            break
    assert grants >= 8, f"{grants} scrub accesses after scrubbing was turned on again"
    assert bench.stats["vdef_writes"] - writes_before >= 2 * COMMIT_DEPTH, "entry writes stalled with scrubbing on"
    feed["on"] = False
    dut.spt_scrub_interval.value = 0
    bench.probe = None
    for _ in range(limit):
        if settled():
            break
        await bench.step()
    assert settled(), "entry writes stalled after the second turn-off"
    await bench.drain()
    for index in targets:
        assert int(bench.vdef_handle(index).value) == bench.model.vdef[index], f"VRF default {index} differs"
    bench.finish()

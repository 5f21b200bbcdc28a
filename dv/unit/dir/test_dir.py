"""Unit tests of om_dir against the reference model in dir_model.py.

The bench drives one pipeline slot per cycle (lookup, flip token, record token or bubble) and
follows every lookup through the model at its own stage 2 (displacement read) and stage 5
(record read), so flips and record commits land between a lookup's two reads exactly as in
the hardware. RAM contents are set and checked through the RAM wrappers' `mem` arrays.
"""

import os
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
import cocotb.utils

from tb.full_load import AgedScrubWatch, IntakeGaps, ScrubWatch, full_load_policy
from tb.slot_bench import SlotBench

from dir_model import (DirModel, ERRK_CORRECTED, bucket_of, disp_encode, disp_event, ghh, make_record,
                       record_encode, record_event, slot14)

RECORD_BITS = int(os.environ.get("DIR_RECORD_BITS", "14"))
BUCKET_BITS = int(os.environ.get("DIR_BUCKET_BITS", "12"))
REC_BANK_BITS = 3
CLOCK_PS = 2500
FLIP_MAX = 32
COMMIT_DEPTH = 9
INFO_MASK = (1 << 34) - 1
SCRUB_WINDOW = 64

IDLE, LOOKUP, FLIP, RECORD = "idle", "lookup", "flip", "record"


class Bench(SlotBench):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.model = DirModel(RECORD_BITS, BUCKET_BITS)
        self.pending = {}
        self.rec_queue = deque()
        self.flip_queue = deque()
        self.commits_accepted = 0
        self.record_tokens = 0
        self.flip_state = "idle"
        self.flip_token_sent_at = None
        self.slot_policy = None

    # ----------------------------------------------------------------- reset and sweep
    async def reset(self, garbage=True, first_commit=None):
        dut = self.dut
        self.idle_inputs()
        dut.rst_n.value = 0
        await Timer(3 * CLOCK_PS, unit="ps")
        assert int(dut.dir_rec_wr_ready.value) == 0 and int(dut.dir_flip_wr_ready.value) == 0, \
            "write ports ready in reset"
        if garbage:
            # junk in a few words, which the clearing sweep must overwrite
            for _ in range(16):
                self.set_disp(self.rng.randrange(2), self.rng.randrange(1 << BUCKET_BITS),
                              self.rng.getrandbits(72))
                self.set_rec(self.rng.randrange(1 << RECORD_BITS), self.rng.getrandbits(216))
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.reset()
        self.reset_bench_state()
        if first_commit is not None:
            dut.dir_rec_wr_valid.value = 1
            dut.dir_rec_wr_slot.value = first_commit[0]
            dut.dir_rec_wr_data.value = first_commit[1]
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.dir_rec_wr_ready.value) == 1, "record commit port not ready after reset"
        if first_commit is not None:
            self.model.push_commit(*first_commit)
            self.commits_accepted += 1
            await RisingEdge(dut.clk)
            dut.dir_rec_wr_valid.value = 0
            await ReadOnly()
        assert int(dut.dir_init_done.value) == 0 and int(dut.dir_flip_wr_ready.value) == 0, \
            "init done or flip port ready at the start of the sweep"
        started = cocotb.utils.get_sim_time(unit="ps")
        limit = (1 << max(BUCKET_BITS, RECORD_BITS - REC_BANK_BITS)) + 8
        await self.clearing_sweep(dut.dir_init_done, started, limit, CLOCK_PS)
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.dir_flip_wr_ready.value) == 1, "flip port not ready after the sweep"
        await RisingEdge(dut.clk)

    def reset_bench_state(self):
        self.slots.clear()
        self.pending.clear()
        self.expected.clear()
        self.rec_queue.clear()
        self.flip_queue.clear()
        self.commits_accepted = 0
        self.record_tokens = 0
        self.flip_state = "idle"
        self.backdoor.clear()

    def idle_inputs(self):
        dut = self.dut
        dut.dir_valid_s1.value = 0
        dut.dir_vrf_s1.value = 0
        dut.dir_family_s1.value = 0
        dut.dir_bin_s1.value = 0
        dut.dir_tok_flip_s2.value = 0
        dut.dir_tok_record_s5.value = 0
        dut.dir_rec_wr_valid.value = 0
        dut.dir_rec_wr_slot.value = 0
        dut.dir_rec_wr_data.value = 0
        dut.dir_flip_wr_valid.value = 0
        dut.dir_flip_wr_bucket.value = 0
        dut.dir_flip_wr_d0.value = 0
        dut.dir_flip_wr_d1.value = 0
        dut.dir_flip_wr_last.value = 0
        dut.dir_scrub_interval.value = 0

    # ----------------------------------------------------------------- backdoor
    def disp_handle(self, bank, bucket):
        return self.dut.u_disp.g_bank[bank].u_ram.mem[bucket]

    def rec_handle(self, slot):
        return self.dut.u_rec.g_bank[slot & ((1 << REC_BANK_BITS) - 1)].u_ram.mem[slot >> REC_BANK_BITS]

    def set_disp(self, bank, bucket, raw):
        self.disp_handle(bank, bucket).value = raw

    def set_rec(self, slot, raw):
        self.rec_handle(slot).value = raw

    def load_disp(self, bank, bucket, raw):
        self.set_disp(bank, bucket, raw)
        self.model.write_disp(bank, bucket, raw)

    def load_rec(self, slot, raw):
        self.set_rec(slot, raw)
        self.model.write_rec(slot, raw)

    def compare_images(self, sample=None):
        """Compare the RAM images with the model (every word, or a random sample)."""
        buckets = range(1 << BUCKET_BITS)
        slots = range(1 << RECORD_BITS)
        if sample:
            buckets = self.rng.sample(buckets, sample)
            slots = self.rng.sample(slots, sample)
        bad = 0
        for bank in range(2):
            for bucket in buckets:
                value = self.disp_handle(bank, bucket).value
                if not value.is_resolvable or int(value) != self.model.disp[bank][bucket]:
                    bad += 1
                    if bad < 5:
                        self.dut._log.error("bank %d bucket %d holds %s, model %x", bank, bucket, value,
                                            self.model.disp[bank][bucket])
        for slot in slots:
            value = self.rec_handle(slot).value
            if not value.is_resolvable or int(value) != self.model.rec[slot]:
                bad += 1
                if bad < 5:
                    self.dut._log.error("record %d holds %s, model %x", slot, value, self.model.rec[slot])
        assert bad == 0, f"{bad} RAM words differ from the model"

    # ----------------------------------------------------------------- one cycle
    async def step(self):
        dut = self.dut
        t = self.cycle
        self.model.now = t
        slot = self.slot_policy(self) if self.slot_policy else (IDLE, None)
        self.slots[t] = slot

        kind, key = slot
        dut.dir_valid_s1.value = int(kind == LOOKUP)
        if kind == LOOKUP:
            vrf, family, bin_bits = key
            dut.dir_vrf_s1.value = vrf
            dut.dir_family_s1.value = family
            dut.dir_bin_s1.value = bin_bits
        else:
            # bubbles carry junk, which must be ignored
            dut.dir_vrf_s1.value = self.rng.getrandbits(12)
            dut.dir_family_s1.value = self.rng.getrandbits(1)
            dut.dir_bin_s1.value = self.rng.getrandbits(24)
        dut.dir_tok_flip_s2.value = int(self.slots.get(t - 1, (IDLE,))[0] == FLIP)
        dut.dir_tok_record_s5.value = int(self.slots.get(t - 4, (IDLE,))[0] == RECORD)

        if self.rec_queue:
            slot_value, data = self.rec_queue[0]
            dut.dir_rec_wr_valid.value = 1
            dut.dir_rec_wr_slot.value = slot_value
            dut.dir_rec_wr_data.value = data
        else:
            dut.dir_rec_wr_valid.value = 0
        if self.flip_queue:
            bucket, d0, d1, last = self.flip_queue[0]
            dut.dir_flip_wr_valid.value = 1
            dut.dir_flip_wr_bucket.value = bucket
            dut.dir_flip_wr_d0.value = d0
            dut.dir_flip_wr_d1.value = d1
            dut.dir_flip_wr_last.value = last
        else:
            dut.dir_flip_wr_valid.value = 0

        self.apply_backdoor()

        await ReadOnly()
        seen = {
            "hit": int(dut.dir_hit_s8.value),
            "poison": int(dut.dir_poison_s8.value),
            "def_valid": int(dut.dir_def_valid_s8.value),
            "def_len": int(dut.dir_def_len_s8.value),
            "def_result": int(dut.dir_def_result_s8.value),
            "roots": int(dut.dir_roots_s8.value),
            "err_valid": int(dut.dir_err_valid.value),
            "err_info": int(dut.dir_err_info.value),
        }
        rec_ready = int(dut.dir_rec_wr_ready.value)
        flip_ready = int(dut.dir_flip_wr_ready.value)
        staged = int(dut.dir_flip_staged.value)
        busy = int(dut.dir_flip_busy.value)
        waiting = int(dut.dir_write_waiting.value)
        self.last_waiting = waiting
        if self.probe is not None:
            self.probed = self.probe()

        # write waiting reflects commits queued before this cycle, and scrub accesses when scrubbing
        if self.scrub:
            self.check(waiting or not self.model.commits, "write_waiting low with commits queued")
            for name, walker in (("rec", dut.u_rec_scrub), ("disp", dut.u_disp_scrub)):
                if int(walker.scrub_hit_now.value) and (int(walker.scrub_inflight_q.value)
                                                        or int(walker.scrub_wb_q.value)):
                    self.stats[f"stale_{name}"] += 1
        else:
            self.check(waiting == int(len(self.model.commits) > 0),
                       f"write_waiting {waiting} with {len(self.model.commits)} commits queued")

        # model, in the order of the hardware within this cycle
        previous = self.slots.get(t - 1, (IDLE, None))
        if previous[0] == LOOKUP:
            self.pending[t - 1] = self.model.read_disp(previous[1])
        older = self.slots.get(t - 4, (IDLE, None))
        if older[0] == LOOKUP:
            self.expected[t - 4] = self.model.read_record(self.pending.pop(t - 4))
            if any(self.slots.get(t - 4 + k, (IDLE,))[0] == FLIP for k in (1, 2, 3)):
                self.stats["between"] += 1
        if previous[0] == FLIP:
            self.model.flip_token()
            self.stats["flips"] += 1
        if older[0] == RECORD:
            self.model.record_token()
            self.stats["records"] += 1
        if self.flip_queue and flip_ready:
            bucket, d0, d1, last = self.flip_queue.popleft()
            self.model.flip_entry(bucket, d0, d1)
            if last:
                self.flip_state = "loaded"
        if self.rec_queue and rec_ready:
            self.model.push_commit(*self.rec_queue.popleft())
            self.commits_accepted += 1

        # flip protocol outputs
        if self.flip_state == "loaded" and staged:
            self.flip_state = "staged"
        if self.flip_state == "sent" and not busy:
            self.check(t - self.flip_token_sent_at <= FLIP_MAX + 6, "flip copy too slow")
            self.flip_state = "idle"
        if self.flip_state in ("staged", "sent"):
            self.check(busy == 1 and flip_ready == 0, "flip busy or ready wrong while staged or copying")
        if self.flip_state == "staged":
            self.check(staged == 1, "staged dropped before the flip token")

        # answers: stage 8 outputs and the record event belong to slot t-7, the displacement event to t-4
        disp_answer = self.expected.get(t - 4)
        if disp_answer is not None:
            if disp_answer.disp_err is not None:
                self.stats["disp_err"] += 1
            self.lookup_event("disp", seen["err_valid"] >> 1, seen["err_info"] >> 34, disp_answer.disp_err,
                              disp_answer.disp_addr, t - 4)
        elif seen["err_valid"] & 2:
            self.scrub_event("disp", seen["err_info"] >> 34)
        answer = self.expected.pop(t - 7, None)
        if answer is None:
            self.check(seen["hit"] == 0 and seen["poison"] == 0 and seen["def_valid"] == 0 and seen["roots"] == 0,
                       f"cycle {t}: output without a lookup {seen}")
            if seen["err_valid"] & 1:
                self.scrub_event("rec", seen["err_info"] & INFO_MASK)
        else:
            self.stats["lookups"] += 1
            self.stats["hits"] += answer.hit
            self.stats["poison"] += answer.poison
            self.stats["defaults"] += answer.def_valid
            got = (seen["hit"], seen["poison"], seen["def_valid"], seen["def_len"], seen["def_result"],
                   seen["roots"])
            want = (answer.hit, answer.poison, answer.def_valid, answer.def_len, answer.def_result, answer.roots)
            self.check(got == want, f"slot {t - 7} key {self.slots[t - 7][1]}: got {got}, expected {want}")
            if answer.rec_err is not None:
                self.stats["rec_err"] += 1
            self.lookup_event("rec", seen["err_valid"] & 1, seen["err_info"] & INFO_MASK, answer.rec_err,
                              answer.slot, t - 7)

        self.slots.pop(t - 12, None)
        await RisingEdge(dut.clk)
        self.cycle += 1

    def lookup_event(self, port, valid, info, expected, address, slot):
        if expected is None:
            self.check(not valid, f"slot {slot}: unexpected {port} event {info:#x}")
        elif self.scrub and not valid and expected >> 32 == ERRK_CORRECTED:
            # the scrubber repaired the word before this lookup read it
            self.stats["repaired_before_lookup"] += 1
            if port == "disp":
                bank, bucket = address >> BUCKET_BITS, address & ((1 << BUCKET_BITS) - 1)
                self.model.write_disp(bank, bucket, self.model.scrubbed(self.model.disp[bank][bucket], 1))
            else:
                self.model.write_rec(address, self.model.scrubbed(self.model.rec[address], 3))
        else:
            self.check(valid and info == expected,
                       f"slot {slot}: {port} event {valid}/{info:#x}, expected {expected:#x}")

    def scrub_event(self, port, info):
        """An event in a slot without a lookup must come from the scrubber and match the word's
        contents now or within the last SCRUB_WINDOW cycles."""
        address = info & ((1 << 20) - 1)
        if port == "disp":
            bank, bucket = address >> BUCKET_BITS, address & ((1 << BUCKET_BITS) - 1)
            ok_address = bank < 2
            values = self.model.values_since(("disp", bank, bucket), self.model.disp[bank][bucket],
                                             SCRUB_WINDOW) if ok_address else []
            wanted = [disp_event(raw, address, scrub=1) for raw in values]
        else:
            ok_address = address < (1 << RECORD_BITS)
            values = self.model.values_since(("rec", address), self.model.rec[address],
                                             SCRUB_WINDOW) if ok_address else []
            wanted = [record_event(raw, address, scrub=1) for raw in values]
        self.stats[f"scrub_{port}_{'ue' if info >> 32 else 'ce'}"] += 1
        self.check(self.scrub and info in wanted,
                   f"{port} event {info:#x} without a lookup, expected one of {[hex(w) for w in wanted if w]}")

    async def drain(self):
        """Send every outstanding token and let the pipeline empty."""

        def tokens_only(bench):
            if bench.flip_state == "staged":
                bench.flip_state = "sent"
                bench.flip_token_sent_at = bench.cycle
                return (FLIP, None)
            if bench.commits_accepted > bench.record_tokens:
                bench.record_tokens += 1
                return (RECORD, None)
            return (IDLE, None)

        saved = self.slot_policy
        self.slot_policy = tokens_only
        while (self.flip_state != "idle" or self.rec_queue or self.flip_queue
               or self.commits_accepted > self.record_tokens):
            await self.step()
        await self.run(12)
        self.slot_policy = saved


# --------------------------------------------------------------------- table and traffic
class Table:
    """Random bins with records placed through their displacement pair."""

    def __init__(self, bench, count, aliases):
        self.bench = bench
        rng = bench.rng
        self.bins = []
        seen = set()
        while len(self.bins) < count:
            key = (rng.getrandbits(12), rng.getrandbits(1), rng.getrandbits(rng.choice((8, 16, 23, 24))))
            if key not in seen:
                seen.add(key)
                self.bins.append(key)
        self.by_bucket = {}
        for key in self.bins:
            self.by_bucket.setdefault(bucket_of(key, BUCKET_BITS), []).append(key)
        self.aliases = []
        self.alias_count = aliases

    def random_record(self, key, key_valid=1):
        rng = self.bench.rng
        roots = [rng.getrandbits(23) for _ in range(4)]
        reserved = rng.getrandbits(33) if rng.random() < 0.1 else 0
        return make_record(key_valid, *key, def_valid=rng.getrandbits(1), def_len=rng.randrange(25),
                           def_result=rng.getrandbits(20), roots=roots, reserved=reserved)

    def near_miss(self, key):
        rng = self.bench.rng
        vrf, family, bin_bits = key
        what = rng.randrange(4)
        if what == 0:
            vrf ^= 1 << rng.randrange(12)
        elif what == 1:
            family ^= 1
        elif what == 2:
            bin_bits ^= 1 << rng.randrange(24)
        return (vrf, family, bin_bits), what == 3

    def load(self):
        """Place every bin by backdoor: one displacement pair per bucket in both banks, then records."""
        bench = self.bench
        rng = bench.rng
        for bucket in self.by_bucket:
            raw = disp_encode(rng.getrandbits(14), rng.getrandbits(14))
            bench.load_disp(0, bucket, raw)
            bench.load_disp(1, bucket, raw)
        for key in self.bins:
            bench.load_rec(self.current_slot(key), record_encode(self.random_record(key)))
        # aliases: keys whose record slot holds a record of a key one bit away, or an invalid one
        for _ in range(self.alias_count):
            key = (rng.getrandbits(12), rng.getrandbits(1), rng.getrandbits(24))
            bucket = bucket_of(key, BUCKET_BITS)
            if bucket in self.by_bucket:
                continue
            raw = disp_encode(rng.getrandbits(14), rng.getrandbits(14))
            bench.load_disp(0, bucket, raw)
            bench.load_disp(1, bucket, raw)
            other, invalid = self.near_miss(key)
            record = self.random_record(key if invalid else other, key_valid=0 if invalid else 1)
            bench.load_rec(self.current_slot(key), record_encode(record))
            self.aliases.append(key)

    def current_slot(self, key):
        model = self.bench.model
        state = model.read_disp(key)
        return model.read_record(state).slot


def lookup_policy(table, lookup_rate=0.85, record_rate=0.3, focus=None, send_flip=True):
    """Slot chooser: lookups of table bins, aliases and random keys, record tokens when queued,
    and the flip token once staged, placed right behind a lookup of a flipped bin."""

    def choose(bench):
        rng = bench.rng
        previous = bench.slots.get(bench.cycle - 1, (IDLE, None))
        if bench.flip_state == "staged" and send_flip:
            hot = focus() if focus else ()
            if previous[0] == LOOKUP and (not hot or previous[1] in hot or rng.random() < 0.2):
                bench.flip_state = "sent"
                bench.flip_token_sent_at = bench.cycle
                return (FLIP, None)
        if bench.commits_accepted > bench.record_tokens and rng.random() < record_rate:
            bench.record_tokens += 1
            return (RECORD, None)
        if rng.random() >= lookup_rate:
            return (IDLE, None)
        pick = rng.random()
        hot = focus() if focus else ()
        if hot and pick < 0.5:
            key = rng.choice(hot)
        elif pick < 0.75 or not table.aliases:
            key = rng.choice(table.bins)
        elif pick < 0.88:
            key = rng.choice(table.aliases)
        else:
            key = (rng.getrandbits(12), rng.getrandbits(1), rng.getrandbits(24))
        return (LOOKUP, key)

    return choose


class Flipper:
    """Starts flips that move bins of a few buckets to new slots, with their records committed first."""

    def __init__(self, bench, table):
        self.bench = bench
        self.table = table
        self.hot = []

    def start(self, entries=None):
        bench = self.bench
        rng = bench.rng
        table = self.table
        count = entries or rng.choice((1, 2, 3, 5, 8, 13, FLIP_MAX))
        buckets = rng.sample(sorted(table.by_bucket), min(count, len(table.by_bucket)))
        while len(buckets) < count:
            bucket = rng.randrange(1 << BUCKET_BITS)
            if bucket not in buckets:
                buckets.append(bucket)
        self.hot = []
        entries_out = []
        for index, bucket in enumerate(buckets):
            d0, d1 = rng.getrandbits(14), rng.getrandbits(14)
            entries_out.append((bucket, d0, d1, int(index == len(buckets) - 1)))
            for key in table.by_bucket.get(bucket, ()):
                _, h1, h2 = ghh(*key)
                new_slot = slot14(h1, h2, d0, d1) & ((1 << RECORD_BITS) - 1)
                bench.rec_queue.append((new_slot, table.random_record(key)))
                self.hot.append(key)
        bench.flip_queue.extend(entries_out)
        bench.flip_state = "loading"

    def focus(self):
        return self.hot


# --------------------------------------------------------------------- tests
async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    bench = Bench(dut, seed * 7919 + cocotb.RANDOM_SEED)
    await bench.reset()
    return bench


@cocotb.test()
async def sweep_and_empty_lookups(dut):
    """After the sweep every word is the zero codeword and every lookup misses without errors."""
    bench = await start(dut, 11)
    bench.compare_images()
    bench.slot_policy = lambda b: (LOOKUP, (b.rng.getrandbits(12), b.rng.getrandbits(1), b.rng.getrandbits(24)))
    await bench.run(400)
    await bench.drain()
    assert bench.stats["hits"] == 0 and bench.stats["lookups"] > 300
    bench.finish()


@cocotb.test()
async def lookups_and_record_commits(dut):
    """Back-to-back lookups of placed bins, with record commits landing by token between them."""
    bench = await start(dut, 23)
    table = Table(bench, 400, 60)
    table.load()
    policy = lookup_policy(table, lookup_rate=0.9, record_rate=0.25)
    bench.slot_policy = policy
    for _ in range(60):
        # rewrite a few bins in place, sometimes to invalid, sometimes to a near-miss key
        for _ in range(bench.rng.randrange(1, 6)):
            key = bench.rng.choice(table.bins)
            choice = bench.rng.random()
            if choice < 0.7:
                record = table.random_record(key)
            elif choice < 0.85:
                record = table.random_record(key, key_valid=0)
            else:
                record = table.random_record(table.near_miss(key)[0])
            bench.rec_queue.append((table.current_slot(key), record))
        await bench.run(bench.rng.randrange(10, 60))
    # fill the commit queue past its depth with no tokens, so the port must stall
    bench.slot_policy = lookup_policy(table, lookup_rate=1.0, record_rate=0.0)
    for _ in range(COMMIT_DEPTH + 4):
        key = bench.rng.choice(table.bins)
        bench.rec_queue.append((table.current_slot(key), table.random_record(key)))
    await bench.run(40)
    assert bench.rec_queue, "commit port took more than the queue depth"
    bench.slot_policy = policy
    await bench.run(300)
    await bench.drain()
    bench.compare_images()
    assert bench.stats["records"] > 150 and bench.stats["hits"] > 1000
    bench.finish()


@cocotb.test()
async def flips_between_reads(dut):
    """Flips whose token lands between a lookup's displacement read and its record read."""
    bench = await start(dut, 37)
    table = Table(bench, 300, 20)
    table.load()
    flipper = Flipper(bench, table)
    bench.slot_policy = lookup_policy(table, lookup_rate=0.95, record_rate=0.5, focus=flipper.focus)
    for number in range(80):
        while bench.flip_state != "idle":
            await bench.step()
        flipper.start(entries=FLIP_MAX if number % 10 == 0 else None)
        await bench.run(bench.rng.randrange(0, 20))
    while bench.flip_state != "idle":
        await bench.step()
    await bench.drain()
    bench.compare_images()
    dut._log.info("lookups between a flip's reads: %d", bench.stats["between"])
    assert bench.stats["flips"] == 80 and bench.stats["between"] > 100
    bench.finish()


@cocotb.test()
async def ecc_errors(dut):
    """Single and double bit errors in displacement words and record codewords, set by backdoor."""
    bench = await start(dut, 41)
    table = Table(bench, 200, 10)
    table.load()
    flipper = Flipper(bench, table)
    bench.slot_policy = lookup_policy(table, lookup_rate=0.9, record_rate=0.3, focus=flipper.focus)
    rng = bench.rng
    flips_done = 0
    for round_number in range(150):
        key = rng.choice(table.bins)
        target = rng.random()
        if target < 0.4:
            bank = bench.model.active
            bucket = bucket_of(key, BUCKET_BITS)
            bits = rng.sample(range(72), rng.choice((1, 1, 2)))
            mask = sum(1 << bit for bit in bits)

            def corrupt_disp(bank=bank, bucket=bucket, mask=mask):
                bench.load_disp(bank, bucket, bench.model.disp[bank][bucket] ^ mask)
            bench.backdoor.append(corrupt_disp)
        else:
            slot = table.current_slot(key)
            codewords = rng.sample(range(3), rng.choice((1, 1, 2, 3)))
            mask = 0
            for codeword in codewords:
                bits = rng.sample(range(72), rng.choice((1, 1, 2)))
                mask |= sum(1 << (72 * codeword + bit) for bit in bits)

            def corrupt_rec(slot=slot, mask=mask):
                bench.load_rec(slot, bench.model.rec[slot] ^ mask)
            bench.backdoor.append(corrupt_rec)
        saved = flipper.hot
        flipper.hot = [key]
        await bench.run(rng.randrange(20, 60))
        flipper.hot = saved
        if bench.flip_state == "idle" and rng.random() < 0.3:
            flipper.start()
            flips_done += 1
    while bench.flip_state != "idle":
        await bench.step()
    await bench.drain()
    bench.compare_images()
    stats = bench.stats
    assert stats["disp_err"] > 100 and stats["rec_err"] > 100 and stats["poison"] > 100, stats
    bench.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic with a flip staged and commits queued; the sweep clears everything."""
    bench = await start(dut, 53)
    table = Table(bench, 150, 10)
    table.load()
    flipper = Flipper(bench, table)
    bench.slot_policy = lookup_policy(table, lookup_rate=0.9, record_rate=0.0, focus=flipper.focus,
                                      send_flip=False)
    flipper.start(entries=6)
    await bench.run(200)
    assert bench.flip_state == "staged" and bench.model.commits, "no state to lose"
    key = table.bins[0]
    first = (table.current_slot(key), table.random_record(key))
    await bench.reset(garbage=False, first_commit=first)
    await ReadOnly()
    assert int(dut.dir_flip_busy.value) == 0 and int(dut.dir_flip_staged.value) == 0
    assert int(dut.dir_write_waiting.value) == 1
    await RisingEdge(dut.clk)
    bench.compare_images()
    # the commit taken in the first cycle after reset lands by token, then traffic resumes
    table.load()
    bench.slot_policy = lookup_policy(table, lookup_rate=0.9, record_rate=0.4, focus=flipper.focus)
    await bench.run(300)
    flipper.start()
    while bench.flip_state != "idle":
        await bench.step()
    await bench.drain()
    bench.compare_images()
    bench.finish()


def scrub_all(model):
    """Every word that the scrubber can repair (corrected errors only) in its repaired form."""
    for bank in range(2):
        for bucket, raw in enumerate(model.disp[bank]):
            event = disp_event(raw, 0)
            if event is not None and event >> 32 == ERRK_CORRECTED:
                model.disp[bank][bucket] = model.scrubbed(raw, 1)
    for slot, raw in enumerate(model.rec):
        event = record_event(raw, slot)
        if event is not None and event >> 32 == ERRK_CORRECTED:
            model.rec[slot] = model.scrubbed(raw, 3)


async def scrub_passes(bench, count):
    """Run until both scrubbers have wrapped their address count times."""
    dut = bench.dut
    for walker in (dut.u_disp_scrub, dut.u_rec_scrub):
        wraps = 0
        last = int(walker.scrub_scan_q.value)
        while wraps < count:
            await bench.step()
            now = int(walker.scrub_scan_q.value)
            wraps += int(now < last)
            last = now


@cocotb.test()
async def scrubbing(dut):
    """Scrubber reads in idle slots, reports with the scrub flag, repairs corrected words and
    drops a repair when a commit or flip wrote the word after the scrub read."""
    bench = await start(dut, 67)
    bench.scrub = True
    rng = bench.rng
    table = Table(bench, 120, 10)
    table.load()
    flipper = Flipper(bench, table)
    bench.slot_policy = lookup_policy(table, lookup_rate=0.6, record_rate=0.5, focus=flipper.focus)
    dut.dir_scrub_interval.value = 1
    hot_slots = []

    def clean_disp(bank, bucket):
        return disp_event(bench.model.disp[bank][bucket], 0) is None

    def clean_rec(slot):
        return record_event(bench.model.rec[slot], slot) is None

    for round_number in range(400):
        target = rng.random()
        if target < 0.3:
            bank = bench.model.active
            if bench.flip_state == "idle" and not bench.flip_queue and rng.random() < 0.3:
                bank = 1 - bank
            bucket = bucket_of(rng.choice(table.bins), BUCKET_BITS) if rng.random() < 0.6 else \
                rng.randrange(1 << BUCKET_BITS)
            if clean_disp(bank, bucket):
                bits = rng.sample(range(72), 1 if rng.random() < 0.8 else 2)
                mask = sum(1 << bit for bit in bits)
                bench.backdoor.append(lambda bank=bank, bucket=bucket, mask=mask:
                                      bench.load_disp(bank, bucket, bench.model.disp[bank][bucket] ^ mask))
        else:
            key = rng.choice(table.bins) if rng.random() < 0.6 else None
            slot = table.current_slot(key) if key else rng.randrange(1 << RECORD_BITS)
            if clean_rec(slot):
                mask = 0
                for codeword in rng.sample(range(3), 1 if rng.random() < 0.8 else 2):
                    bits = rng.sample(range(72), 1 if rng.random() < 0.85 else 2)
                    mask |= sum(1 << (72 * codeword + bit) for bit in bits)
                bench.backdoor.append(lambda slot=slot, mask=mask:
                                      bench.load_rec(slot, bench.model.rec[slot] ^ mask))
                if key:
                    hot_slots.append(key)
        # commits to bins whose records carry errors, racing the scrubber's repairs
        if hot_slots and rng.random() < 0.5:
            key = rng.choice(hot_slots)
            bench.rec_queue.append((table.current_slot(key), table.random_record(key)))
        if bench.flip_state == "idle" and rng.random() < 0.05:
            flipper.start()
        await bench.run(rng.randrange(5, 30))
    # races: a corrected word written by a commit or a flip entry just as the scrubber reaches it
    disp_races = rec_races = 0
    for _ in range(3000):
        if disp_races >= 40 and rec_races >= 150:
            break
        while bench.flip_state != "idle":
            await bench.step()
        slot = (int(dut.u_rec_scrub.scrub_scan_q.value) + rng.randrange(1, 4)) % (1 << RECORD_BITS)
        if clean_rec(slot):
            mask = 1 << rng.randrange(216)
            bench.backdoor.append(lambda slot=slot, mask=mask: bench.load_rec(slot, bench.model.rec[slot] ^ mask))
            bench.rec_queue.append((slot, table.random_record(rng.choice(table.bins))))
            rec_races += 1
        address = int(dut.u_disp_scrub.scrub_scan_q.value)
        bank, bucket = (address >> BUCKET_BITS) & 1, address & ((1 << BUCKET_BITS) - 1)
        if bank != bench.model.active and clean_disp(bank, bucket):
            mask = 1 << rng.randrange(72)
            bench.backdoor.append(lambda bank=bank, bucket=bucket, mask=mask:
                                  bench.load_disp(bank, bucket, bench.model.disp[bank][bucket] ^ mask))
            # the flip entry goes in once the scrubber has read the word
            for _ in range(40):
                await bench.step()
                if int(dut.u_disp_scrub.scrub_scan_q.value) != address:
                    break
            bench.flip_queue.append((bucket, rng.getrandbits(14), rng.getrandbits(14), 1))
            bench.flip_state = "loading"
            disp_races += 1
        await bench.run(rng.randrange(2, 8))
    while bench.flip_state != "idle":
        await bench.step()
    await bench.drain()
    # no more errors: two full passes repair every word that can be repaired
    await scrub_passes(bench, 2)
    dut.dir_scrub_interval.value = 0
    await bench.run(20)
    scrub_all(bench.model)
    bench.compare_images()
    stats = bench.stats
    dut._log.info("scrub stats %s", dict(stats))
    assert stats["scrub_rec_ce"] > 50 and stats["scrub_disp_ce"] > 20 and stats["scrub_rec_ue"] > 5, stats
    assert stats["stale_rec"] > 5 and stats["stale_disp"] > 5, "too few scrub reads overtaken by a write"
    bench.finish()


# --------------------------------------------------------------------- scrubbing at full load
DISP_STAGE = 2
RECORD_STAGE = 5


def scrubber_probe(dut):
    return {
        "rec": (int(dut.dir_rscrub_req.value), int(dut.dir_rscrub_grant.value), int(dut.dir_rscrub_write.value),
                int(dut.dir_rscrub_addr.value)),
        "disp": (int(dut.dir_dscrub_req.value), int(dut.dir_dscrub_grant.value), int(dut.dir_dscrub_write.value),
                 int(dut.dir_dscrub_addr.value)),
        "pass": int(dut.dir_scrub_pass.value),
        "commit": int(dut.dir_commit_write.value),
        # the head slot register is not reset, so it is unknown until the first commit
        "commit_slot": int(slot_value) if (slot_value := dut.u_rec_scrub.scrub_write_addr.value).is_resolvable else None,
    }


@cocotb.test()
async def scrub_at_full_load(dut):
    """Keys every cycle and no update: the bubbles forced for the waiting scrubbers give both of them
    their slots, each access within BUBBLE + 1 + s cycles of its request, each pass within the
    specified bound, planted single-bit errors in records and both displacement banks repaired, and
    each pass reported once."""
    bench = await start(dut, 83)
    bench.scrub = True
    rng = bench.rng
    table = Table(bench, 60, 0)
    table.load()
    bubble = 3
    interval = 2
    passes = 2
    used_slots = {table.current_slot(key) for key in table.bins}
    records = 1 << RECORD_BITS
    disp_words = 2 << BUCKET_BITS

    # errors only in words that no lookup reads, so that the scrubber alone finds them
    planted_rec = {}
    for slot in (rng.randrange(records // 2), records - 1):
        while slot in used_slots:
            slot = (slot + 1) % records
        planted_rec[slot] = 1 << (72 * rng.randrange(3) + rng.randrange(72))
    planted_disp = {}
    for address in (rng.randrange(1 << BUCKET_BITS), (1 << BUCKET_BITS) + rng.randrange(1 << BUCKET_BITS),
                    disp_words - 1):
        while (address & ((1 << BUCKET_BITS) - 1)) in table.by_bucket:
            address = (address + 1) % disp_words
        planted_disp[address] = 1 << rng.randrange(72)
    for slot, mask in planted_rec.items():
        bench.load_rec(slot, bench.model.rec[slot] ^ mask)
    for address, mask in planted_disp.items():
        bank, bucket = address >> BUCKET_BITS, address & ((1 << BUCKET_BITS) - 1)
        bench.load_disp(bank, bucket, bench.model.disp[bank][bucket] ^ mask)

    gaps = IntakeGaps(bubble)
    bench.slot_policy = full_load_policy(gaps, lambda bench: (LOOKUP, bench.rng.choice(table.bins)), (IDLE, None))
    bench.probe = lambda: scrubber_probe(dut)
    dut.dir_scrub_interval.value = interval
    watches = {"rec": (ScrubWatch("rec", RECORD_STAGE, records, planted_rec, bubble, interval), 0),
               "disp": (ScrubWatch("disp", DISP_STAGE, disp_words, planted_disp, bubble, interval), 1)}
    limit = passes * max(watch.per_pass for watch, _ in watches.values()) + 200
    for _ in range(limit):
        await bench.step()
        seen = bench.probed
        for name, (watch, pass_bit) in watches.items():
            watch.observe(bench.cycle - 1, *seen[name], (seen["pass"] >> pass_bit) & 1)
        if min(watch.pulses for watch, _ in watches.values()) >= passes:
            break
    bench.probe = None
    for name, (watch, _) in watches.items():
        assert watch.pulses >= passes, f"{name}: {watch.pulses} passes reported after {limit} cycles"
        watch.check_done()
    dut.dir_scrub_interval.value = 0
    await bench.run(12)
    for slot in planted_rec:
        assert int(bench.rec_handle(slot).value) == bench.model.scrubbed(bench.model.rec[slot], 3), slot
    for address in planted_disp:
        bank, bucket = address >> BUCKET_BITS, address & ((1 << BUCKET_BITS) - 1)
        assert int(bench.disp_handle(bank, bucket).value) == bench.model.scrubbed(bench.model.disp[bank][bucket], 1)
    dut._log.info("bubbles %d, longest waits %s", len(gaps.decided),
                  {name: watch.longest for name, (watch, _) in watches.items()})
    bench.finish()


@cocotb.test()
async def record_commit_and_scrub_meet(dut):
    """A record commit and a scrub read of a damaged record meet at stage 5: the commit writes and the
    scrubber reads in the next free slot, then repairs the word. A commit that rewrites the scrubbed
    record 1, 2, 3 or 5 cycles after the scrub read makes the scrubber drop its write-back."""
    bench = await start(dut, 89)
    bench.scrub = True
    rng = bench.rng
    table = Table(bench, 40, 0)
    table.load()
    used_slots = {table.current_slot(key) for key in table.bins}
    targets = []
    slot = 2
    while len(targets) < 5:
        if slot not in used_slots:
            targets.append(slot)
        slot += 1
    masks = {slot: 1 << (72 * rng.randrange(3) + rng.randrange(72)) for slot in targets}
    for slot, mask in masks.items():
        bench.load_rec(slot, bench.model.rec[slot] ^ mask)
    plan = {}

    def planned(bench):
        # every slot a lookup of a clean record unless the plan says otherwise
        return plan.pop(bench.cycle, None) or (LOOKUP, rng.choice(table.bins))

    bench.slot_policy = planned
    bench.probe = lambda: scrubber_probe(dut)
    dut.dir_scrub_interval.value = 1
    await bench.run(8)

    async def reach(slot):
        """Give the scrubber one free stage-5 slot at a time until its next read is the given slot."""
        for _ in range(8 * (slot + 2)):
            if int(dut.u_rec_scrub.scrub_scan_q.value) >= slot:
                break
            plan[bench.cycle] = (IDLE, None)
            await bench.run(8)
        assert int(dut.u_rec_scrub.scrub_scan_q.value) == slot

    async def commit(slot):
        record = table.random_record(rng.choice(table.bins))
        bench.rec_queue.append((slot, record))
        while bench.rec_queue:
            await bench.step()
        return record_encode(record)

    # the commit's token and the scrub read meet at stage 5, then stage 5 stays free
    other = rng.choice(sorted(set(range(1 << RECORD_BITS)) - used_slots - set(targets)))
    committed = await commit(other)
    await reach(targets[0])
    first = bench.cycle
    plan[first] = (RECORD, None)
    bench.record_tokens += 1
    for offset in range(1, 9):
        plan[first + offset] = (IDLE, None)
    meeting = first + 4
    log = {}
    for _ in range(16):
        await bench.step()
        log[bench.cycle - 1] = bench.probed
        if bench.cycle - 1 == meeting + 1:
            dut.dir_scrub_interval.value = 0
    seen = log[meeting]
    assert seen["commit"] and seen["rec"][0] and not seen["rec"][1], seen
    seen = log[meeting + 1]
    assert seen["rec"][1] and not seen["rec"][2] and seen["rec"][3] == targets[0], seen
    assert any(entry["rec"][1] and entry["rec"][2] and entry["rec"][3] == targets[0] for entry in log.values()), \
        "no write-back after the meeting"
    assert int(bench.rec_handle(targets[0]).value) == bench.model.scrubbed(bench.model.rec[targets[0]], 3), \
        "record not repaired after meeting a commit"
    assert int(bench.rec_handle(other).value) == committed, "commit lost"

    # commits to the scrubbed record behind the scrub read; stage 5 is busy until the token and free after it
    for slot, delay in zip(targets[1:], (1, 2, 3, 5)):
        await commit(slot)
        dut.dir_scrub_interval.value = 1
        await reach(slot)
        read_cycle = bench.cycle + 4
        plan[bench.cycle] = (IDLE, None)
        plan[read_cycle + delay - 4] = (RECORD, None)
        bench.record_tokens += 1
        for offset in range(delay + 1, delay + 7):
            plan[read_cycle + offset - 4] = (IDLE, None)
        stale = 0
        read_seen = False
        for _ in range(delay + 16):
            await bench.step()
            number = bench.cycle - 1
            seen = bench.probed
            if number == read_cycle:
                read_seen = seen["rec"][1] and not seen["rec"][2] and seen["rec"][3] == slot
                dut.dir_scrub_interval.value = 0
            if number == read_cycle + delay:
                assert seen["commit"] and seen["commit_slot"] == slot, (delay, seen)
            stale += seen["rec"][1] and seen["rec"][2] and seen["rec"][3] == slot
        assert read_seen, f"no scrub read of slot {slot} in cycle {read_cycle}"
        assert stale == 0, f"write-back of slot {slot} landed after a commit {delay} cycles behind its read"
        assert int(bench.rec_handle(slot).value) == bench.model.rec[slot], f"slot {slot} lost its commit"
    bench.probe = None
    dut.dir_scrub_interval.value = 0
    await bench.drain()
    bench.finish()


# with commits waiting, a record scrub access waits for at most this many free stage-5 cycles: the commits
# that age it, the commits held in the queue and its head register once the record port closes, and its own
RECORD_WAIT_SLOTS = 4 + COMMIT_DEPTH + 1


@cocotb.test()
async def record_stream_beside_scrub_at_full_load(dut):
    """Keys every cycle and a record write offered in every cycle, each committed by a token in the next
    cycle without a lookup, so that without the scrub age every free stage-5 cycle would carry a commit.
    Once four commits have passed a waiting record scrub access, the record port stays closed until the
    access is made: each access within 14 x (BUBBLE + 1) + s cycles, each write-back within that and 4
    cycles more of its read, planted errors repaired and every lookup and commit as the model says."""
    bench = await start(dut, 97)
    bench.scrub = True
    rng = bench.rng
    table = Table(bench, 60, 0)
    table.load()
    bubble = 3
    interval = 1
    records = 1 << RECORD_BITS
    used_slots = {table.current_slot(key) for key in table.bins}
    spare = [slot for slot in range(records) if slot not in used_slots]
    planted = {slot: 1 << (72 * rng.randrange(3) + rng.randrange(72)) for slot in spare[3:40:12]}
    targets = [slot for slot in spare if slot not in planted][:48]
    for slot, mask in planted.items():
        bench.load_rec(slot, bench.model.rec[slot] ^ mask)
    last_slot = max(planted) + 8

    gaps = IntakeGaps(bubble)

    def policy(bench):
        if bench.cycle > 0:
            gaps.decide(bench.cycle - 1, bench.last_waiting)
        if not gaps.gap(bench.cycle, 1):
            return (LOOKUP, bench.rng.choice(table.bins))
        if bench.commits_accepted > bench.record_tokens:
            bench.record_tokens += 1
            return (RECORD, None)
        return (IDLE, None)

    bench.slot_policy = policy
    bench.probe = lambda: scrubber_probe(dut)
    dut.dir_scrub_interval.value = interval
    watches = {"rec": AgedScrubWatch("rec", RECORD_WAIT_SLOTS * (bubble + 1) + RECORD_STAGE, planted, last_slot),
               "disp": AgedScrubWatch("disp", bubble + 1 + DISP_STAGE)}
    records = watches["rec"]
    commits_before = bench.stats["records"]
    held = 0
    for _ in range(RECORD_WAIT_SLOTS * (bubble + 1) * (last_slot + 4 * len(planted)) + 400):
        if len(bench.rec_queue) < 2:
            slot = rng.choice(targets)
            bench.rec_queue.append((slot, table.random_record(rng.choice(table.bins))))
        await bench.step()
        number = bench.cycle - 1
        seen = bench.probed
        held += bool(bench.rec_queue) and not int(dut.dir_rec_wr_ready.value) and \
            int(dut.dir_commit_count.value) < COMMIT_DEPTH - 1
        for name, watch in watches.items():
            watch.observe(number, *seen[name])
        if records.done:
            break
    bench.probe = None
    commits = bench.stats["records"] - commits_before
    accesses = records.accesses
    assert records.done, f"the record scrubber did not reach slot {last_slot}"
    assert records.repaired == set(planted), f"repaired {sorted(records.repaired)} of {sorted(planted)}"
    assert held > 0, "the record port never held a write back for the scrubber"
    assert commits >= 4 * accesses, f"{commits} record commits beside {accesses} scrub accesses"
    dut.dir_scrub_interval.value = 0
    await bench.drain()
    for slot in planted:
        bench.model.write_rec(slot, bench.model.scrubbed(bench.model.rec[slot], 3))
    bench.compare_images()
    dut._log.info("longest waits %s, %d record scrub accesses, %d record commits, %d cycles with the port held",
                  {name: watch.longest for name, watch in watches.items()}, accesses, commits, held)
    bench.finish()


@cocotb.test()
async def record_port_after_scrub_turned_off(dut):
    """SCRUB is written to 0 while an aged record scrub access waits. The read is no longer due, so nothing holds
    the record port: the record write waiting at the port is taken and lands, and a batch of twice the queue's
    depth follows within a bound. Scrubbing is then turned on again, the scrubber makes its accesses, and record
    writes still pass."""
    bench = await start(dut, 101)
    bench.scrub = True
    rng = bench.rng
    table = Table(bench, 60, 0)
    table.load()
    bubble = 3
    used_slots = {table.current_slot(key) for key in table.bins}
    targets = [slot for slot in range(1 << RECORD_BITS) if slot not in used_slots][:48]
    gaps = IntakeGaps(bubble)
    feed = {"on": True}

    def policy(bench):
        if bench.cycle > 0:
            gaps.decide(bench.cycle - 1, bench.last_waiting)
        if feed["on"] and len(bench.rec_queue) < 2:
            bench.rec_queue.append((rng.choice(targets), table.random_record(rng.choice(table.bins))))
        if not gaps.gap(bench.cycle, 1):
            return (LOOKUP, rng.choice(table.bins))
        if bench.commits_accepted > bench.record_tokens:
            bench.record_tokens += 1
            return (RECORD, None)
        return (IDLE, None)

    def probe():
        return (int(dut.dir_rscrub_req.value), int(dut.dir_rscrub_grant.value), int(dut.dir_rscrub_write.value),
                int(dut.dir_rscrub_aged.value), int(dut.dir_rec_wr_ready.value))

    bench.slot_policy = policy
    bench.probe = probe
    dut.dir_scrub_interval.value = 1
    found = False
    for _ in range(4000):
        await bench.step()
        request, grant, write, aged, _ = bench.probed
        if request and aged and not grant and not write:
            found = True
            break
    assert found, "no aged record scrub read waited"
    dut.dir_scrub_interval.value = 0
    assert bench.rec_queue, "no record write waited at the port"

    # the waiting write, then a batch of twice the queue's depth
    feed["on"] = False
    batch = 2 * COMMIT_DEPTH
    for _ in range(batch):
        bench.rec_queue.append((rng.choice(targets), table.random_record(rng.choice(table.bins))))
    accepted_before = bench.commits_accepted
    offered = len(bench.rec_queue)
    limit = 16 * (offered + COMMIT_DEPTH) * (bubble + 1)
    closed = 0
    for _ in range(limit):
        if not bench.rec_queue and bench.commits_accepted == bench.record_tokens and not bench.model.commits:
            break
        await bench.step()
        closed += not bench.probed[4]
    taken = bench.commits_accepted - accepted_before
    assert not bench.rec_queue and not bench.model.commits, \
        f"record port stalled after scrubbing was turned off: {taken} of {offered} writes taken in {limit} " \
        f"cycles, port closed in {closed} of them, {len(bench.model.commits)} still queued"
    await bench.run(12)
    bench.compare_images()

    # scrubbing on again: accesses are made and record writes still pass
    feed["on"] = True
    dut.dir_scrub_interval.value = 1
    grants = 0
    accepted_before = bench.commits_accepted
    for _ in range(64 * (bubble + 1) * 4):
        await bench.step()
        grants += bench.probed[1]
        if grants >= 8 and bench.commits_accepted - accepted_before >= 2 * COMMIT_DEPTH:
            break
    assert grants >= 8, f"{grants} record scrub accesses after scrubbing was turned on again"
    assert bench.commits_accepted - accepted_before >= 2 * COMMIT_DEPTH, "record writes stalled with scrubbing on"
    feed["on"] = False
    dut.dir_scrub_interval.value = 0
    bench.probe = None
    for _ in range(limit):
        if not bench.rec_queue and bench.commits_accepted == bench.record_tokens and not bench.model.commits:
            break
        await bench.step()
    assert not bench.rec_queue and not bench.model.commits, "record writes stalled after the second turn-off"
    await bench.drain()
    bench.compare_images()
    bench.finish()

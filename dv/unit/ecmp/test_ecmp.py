"""Unit tests of om_ecmp against the reference model in ecmp_model.py.

The bench drives one pipeline slot per cycle at stage 49 (a lookup that asks for resolution, a commit token, or a
cycle with neither) and follows every lookup through the model at its group read (stage 49) and its member read
(stage 52), so that commits land between a lookup's two reads as they do in the pipeline. A token's group bit acts
in its stage-49 cycle and its member bit three cycles later. Table contents are set and checked through the RAM
wrappers' arrays, except in the build on macro models, which has none and loads its tables through the write ports.
"""

import os
from collections import deque

import cocotb
import cocotb.utils
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from model import secded
from tb.full_load import AgedScrubWatch, IntakeGaps
from tb.slot_bench import SlotBench

from ecmp_model import (ERRK_CORRECTED, GROUP_NUMBERS, SIZE_MAX, EcmpModel, group_entry, member_word, read_event,
                        scrubbed)

GROUP_BITS = int(os.environ.get("ECMP_GROUP_BITS", "12"))
SLOT_BITS = int(os.environ.get("ECMP_SLOT_BITS", "14"))
BACKDOOR = os.environ.get("ECMP_BACKDOOR", "1") == "1"
GROUPS = 1 << GROUP_BITS
WORDS = 1 << (SLOT_BITS - 1)
SLOTS = 1 << SLOT_BITS
CLOCK_PS = 2500
COMMIT_QUEUE = 4
POSTED_QUEUE = 8
INFO_MASK = (1 << 34) - 1
ADDRESS_MASK = (1 << 20) - 1
SCRUB_WINDOW = 64
SWEEP_LIMIT = 8192
GROUP_STAGE = 49
MEMBER_STAGE = 52
# free cycles that a waiting ECMP scrub access can lose: four before it ages, the four commits of a full queue,
# and its own
AGED_WAIT_SLOTS = 9

IDLE, LOOKUP, TOKEN = "idle", "lookup", "token"
IDLE_SLOT = (IDLE, None)


class Bench(SlotBench):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.model = EcmpModel(GROUP_BITS, SLOT_BITS)
        self.pending = {}
        self.group_port = deque()
        self.member_port = deque()
        self.slot_policy = None
        self.reset_counts()

    def reset_counts(self):
        self.group_accepted = 0
        self.group_tokens = 0
        self.group_token_cycles = []
        self.member_accepted = 0
        self.member_tokens = 0
        self.posted_accepted = 0
        self.posted_landed = 0
        self.member_reads = set()

    def reset_bench_state(self):
        self.slots.clear()
        self.pending.clear()
        self.expected.clear()
        self.group_port.clear()
        self.member_port.clear()
        self.backdoor.clear()
        self.reset_counts()

    def idle_inputs(self):
        dut = self.dut
        dut.ecmp_lookup_s49.value = 0
        dut.ecmp_group_s49.value = 0
        dut.ecmp_hash_s51.value = 0
        dut.ecmp_tok_group_s49.value = 0
        dut.ecmp_tok_member_s52.value = 0
        dut.ecmp_grp_wr_valid.value = 0
        dut.ecmp_grp_wr_group.value = 0
        dut.ecmp_grp_wr_data.value = 0
        dut.ecmp_mbr_wr_valid.value = 0
        dut.ecmp_mbr_wr_word.value = 0
        dut.ecmp_mbr_wr_data.value = 0
        dut.ecmp_mbr_wr_commit.value = 0
        dut.ecmp_scrub_interval.value = 0

    # ----------------------------------------------------------------- reset and sweep
    async def reset(self, garbage=True, first_writes=None):
        """Reset, with junk planted in the tables that the sweep must clear. first_writes, a group commit and
        a posted member word, are offered in the first cycle after reset."""
        dut = self.dut
        self.idle_inputs()
        dut.rst_n.value = 0
        await Timer(3 * CLOCK_PS, unit="ps")
        assert int(dut.ecmp_grp_wr_ready.value) == 0 and int(dut.ecmp_mbr_wr_ready.value) == 0, \
            "write ports ready in reset"
        assert int(dut.ecmp_init_done.value) == 0, "init done in reset"
        if garbage and BACKDOOR:
            for _ in range(16):
                self.group_handle(self.rng.randrange(GROUPS)).value = self.rng.getrandbits(72)
                self.member_handle(self.rng.randrange(WORDS)).value = self.rng.getrandbits(72)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.reset()
        self.reset_bench_state()
        if first_writes is not None:
            self.group_port.append(first_writes[0])
            self.member_port.append(first_writes[1])
            self.drive_ports()
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.ecmp_grp_wr_ready.value) == 1, "group port not ready after reset"
        assert int(dut.ecmp_mbr_wr_ready.value) == 1, "member port not ready after reset"
        assert int(dut.ecmp_init_done.value) == 0, "init done at the start of the sweep"
        started = cocotb.utils.get_sim_time(unit="ps")
        if first_writes is not None:
            group, data = self.group_port.popleft()
            self.model.push_group_commit(group, data)
            self.group_accepted += 1
            word, data, commit = self.member_port.popleft()
            assert not commit
            self.model.push_posted(word, data)
            self.posted_accepted += 1
            await RisingEdge(dut.clk)
            self.drive_ports()
            await ReadOnly()
            assert int(dut.ecmp_write_waiting.value) == 1, "first writes not waiting"
            assert int(dut.ecmp_posted_landed.value) == 0, "posted word landed during the sweep"
        cycles = await self.clearing_sweep(dut.ecmp_init_done, started, max(GROUPS, WORDS) + 8, CLOCK_PS)
        assert cycles <= SWEEP_LIMIT, f"sweep took {cycles} cycles"

    # ----------------------------------------------------------------- backdoor
    def group_handle(self, group):
        return self.dut.u_group.u_ram.mem[group]

    def member_handle(self, word):
        return self.dut.u_member.u_ram.mem[word]

    def load_group(self, group, raw):
        self.group_handle(group).value = raw
        self.model.write_group(group, raw)

    def load_member(self, word, raw):
        self.member_handle(word).value = raw
        self.model.write_member(word, raw)

    def compare_images(self):
        if not BACKDOOR:
            return
        bad = 0
        for name, count, handle, image in (("group", GROUPS, self.group_handle, self.model.group),
                                           ("member", WORDS, self.member_handle, self.model.member)):
            for address in range(count):
                value = handle(address).value
                if not value.is_resolvable or int(value) != image[address]:
                    bad += 1
                    if bad < 6:
                        self.dut._log.error("%s %d holds %s, model %x", name, address, value, image[address])
        assert bad == 0, f"{bad} table words differ from the model"

    # ----------------------------------------------------------------- one cycle
    def drive_ports(self):
        dut = self.dut
        rng = self.rng
        if self.group_port:
            group, data = self.group_port[0]
            dut.ecmp_grp_wr_valid.value = 1
            dut.ecmp_grp_wr_group.value = group
            dut.ecmp_grp_wr_data.value = data
        else:
            dut.ecmp_grp_wr_valid.value = 0
            dut.ecmp_grp_wr_group.value = rng.getrandbits(12)
            dut.ecmp_grp_wr_data.value = rng.getrandbits(64)
        if self.member_port:
            word, data, commit = self.member_port[0]
            dut.ecmp_mbr_wr_valid.value = 1
            dut.ecmp_mbr_wr_word.value = word
            dut.ecmp_mbr_wr_data.value = data
            dut.ecmp_mbr_wr_commit.value = commit
        else:
            dut.ecmp_mbr_wr_valid.value = 0
            dut.ecmp_mbr_wr_word.value = rng.getrandbits(13)
            dut.ecmp_mbr_wr_data.value = rng.getrandbits(64)
            dut.ecmp_mbr_wr_commit.value = rng.getrandbits(1)

    def token_due(self):
        group = self.group_accepted > self.group_tokens
        member = self.member_accepted > self.member_tokens
        if not (group or member):
            return None
        if group:
            self.group_tokens += 1
            self.group_token_cycles.append(self.cycle)
        if member:
            self.member_tokens += 1
        return (int(group), int(member))

    def posted_outstanding(self):
        return self.posted_accepted - self.posted_landed + sum(1 for entry in self.member_port if not entry[2])

    async def step(self):
        dut = self.dut
        rng = self.rng
        t = self.cycle
        self.model.now = t
        slot = self.slot_policy(self) if self.slot_policy else IDLE_SLOT
        self.slots[t] = slot
        kind, payload = slot
        dut.ecmp_lookup_s49.value = int(kind == LOOKUP)
        dut.ecmp_group_s49.value = payload[0] if kind == LOOKUP else rng.getrandbits(12)
        older = self.slots.get(t - 2, IDLE_SLOT)
        dut.ecmp_hash_s51.value = older[1][1] if older[0] == LOOKUP else rng.getrandbits(16)
        dut.ecmp_tok_group_s49.value = int(kind == TOKEN and payload[0] == 1)
        member_slot = self.slots.get(t - 3, IDLE_SLOT)
        dut.ecmp_tok_member_s52.value = int(member_slot[0] == TOKEN and member_slot[1][1] == 1)
        self.drive_ports()
        self.apply_backdoor()

        await ReadOnly()
        seen = {
            "valid": int(dut.ecmp_valid_s54.value),
            "poison": int(dut.ecmp_poison_s54.value),
            "empty": int(dut.ecmp_empty_s54.value),
            "member": int(dut.ecmp_member_s54.value),
            "err_valid": int(dut.ecmp_err_valid.value),
            "err_info": int(dut.ecmp_err_info.value),
        }
        group_ready = int(dut.ecmp_grp_wr_ready.value)
        member_ready = int(dut.ecmp_mbr_wr_ready.value)
        landed = int(dut.ecmp_posted_landed.value)
        waiting = int(dut.ecmp_write_waiting.value)
        self.last_waiting = waiting
        if self.probe is not None:
            self.probed = self.probe()

        # handshakes against the queue contents before this cycle's transfers
        group_queued = self.group_accepted - self.group_tokens + int(kind == TOKEN and payload[0] == 1)
        member_queued = len(self.model.member_commits)
        posted_queued = self.posted_accepted - self.posted_landed
        self.check(not group_ready or group_queued < COMMIT_QUEUE, "group port ready with a full queue")
        if self.member_port and self.member_port[0][2]:
            self.check(not member_ready or member_queued < COMMIT_QUEUE, "member port ready with a full queue")
            if not self.scrub:
                self.check(member_ready == int(member_queued < COMMIT_QUEUE), "member commit port refused")
        elif self.member_port:
            self.check(member_ready == int(posted_queued < POSTED_QUEUE),
                       f"posted port ready {member_ready} with {posted_queued} words held")
        busy = bool(self.model.group_commits or self.model.member_commits or posted_queued)
        if self.scrub:
            self.check(waiting or not busy, "write_waiting low with writes queued")
        else:
            self.check(not self.group_port or group_ready == int(group_queued < COMMIT_QUEUE),
                       "group port refused")
            self.check(waiting == int(busy), f"write_waiting {waiting}, writes queued {busy}")

        # model, in the order of the hardware within this cycle
        if kind == LOOKUP:
            self.pending[t] = self.model.read_group(*payload)
        if member_slot[0] == LOOKUP:
            answer = self.model.read_member(self.pending.pop(t - 3))
            self.expected[t - 3] = answer
            if answer.word is not None:
                self.member_reads.add(t)
                if any(self.slots.get(t - k, IDLE_SLOT)[0] == TOKEN and self.slots[t - k][1][1] for k in (4, 5)):
                    self.stats["member_commit_between_reads"] += 1
        if kind == TOKEN and payload[0]:
            self.check(bool(self.model.group_commits), "group token without a queued commit")
            self.model.group_token()
            self.stats["group_tokens"] += 1
        if member_slot[0] == TOKEN and member_slot[1][1]:
            self.check(bool(self.model.member_commits), "member token without a queued commit")
            self.model.member_token()
            self.stats["member_tokens"] += 1
        if landed:
            self.check(t not in self.member_reads, "posted word landed beside a member read")
            self.check(not (member_slot[0] == TOKEN and member_slot[1][1]), "posted word landed beside a commit")
            self.check(bool(self.model.posted), "posted word landed that was never accepted")
            if self.model.posted:
                self.model.posted_lands()
                self.posted_landed += 1
                self.stats["posted_landed"] += 1
        if self.group_port and group_ready:
            self.model.push_group_commit(*self.group_port.popleft())
            self.group_accepted += 1
        if self.member_port and member_ready:
            word, data, commit = self.member_port.popleft()
            if commit:
                self.model.push_member_commit(word, data)
                self.member_accepted += 1
            else:
                self.model.push_posted(word, data)
                self.posted_accepted += 1

        # stage-54 outputs belong to slot t - 5, the group event to slot t - 3, the member event to slot t - 6
        answer = self.expected.get(t - 5)
        got = (seen["valid"], seen["poison"], seen["empty"], seen["member"])
        if answer is None:
            self.check(got == (0, 0, 0, 0), f"outputs {got} without a lookup")
        else:
            want = answer.outputs()
            self.check(got == want, f"slot {t - 5} {self.slots[t - 5][1]}: got {got}, expected {want} ({answer})")
            self.stats["lookups"] += 1
            self.stats["poison"] += answer.poison
            self.stats["empty"] += answer.empty
            self.stats["resolved"] += int(not answer.poison and not answer.empty)
        group_info = seen["err_info"] & INFO_MASK
        member_info = seen["err_info"] >> 34
        answer = self.expected.get(t - 3)
        if answer is not None:
            self.lookup_event("group", seen["err_valid"] & 1, group_info, answer.group_event,
                              self.slots[t - 3][1][0], t - 3)
        elif seen["err_valid"] & 1:
            self.scrub_event("group", group_info)
        answer = self.expected.pop(t - 6, None)
        if answer is not None and answer.word is not None:
            self.lookup_event("member", seen["err_valid"] >> 1, member_info, answer.member_event, answer.word, t - 6)
        elif seen["err_valid"] & 2:
            self.scrub_event("member", member_info)

        self.slots.pop(t - 8, None)
        self.member_reads.discard(t - 8)
        await RisingEdge(dut.clk)
        self.cycle += 1

    def lookup_event(self, table, valid, info, expected, address, slot):
        if expected is None:
            # a lookup without an event of its own leaves the cycle to the scrubber's
            if valid and info >> 31 & 1:
                self.scrub_event(table, info)
            else:
                self.check(not valid, f"slot {slot}: unexpected {table} event {info:#x}")
        elif self.scrub and not valid and expected >> 32 == ERRK_CORRECTED:
            # the scrubber repaired the word before this lookup read it
            self.stats["repaired_before_lookup"] += 1
            if table == "group":
                self.model.write_group(address, scrubbed(self.model.group[address]))
            else:
                self.model.write_member(address, scrubbed(self.model.member[address]))
        else:
            self.check(valid and info == expected,
                       f"slot {slot}: {table} event {valid}/{info:#x}, expected {expected:#x}")
            self.stats[f"lookup_{table}_{'ue' if expected >> 32 else 'ce'}"] += expected >> 33 == 0
            self.stats["format"] += expected >> 33 == 1

    def scrub_event(self, table, info):
        """An event of no lookup must be the scrubber's, for a word whose contents now or within the last
        SCRUB_WINDOW cycles give it."""
        address = info & ADDRESS_MASK
        count = GROUPS if table == "group" else WORDS
        values = self.model.values_since((table, address), SCRUB_WINDOW) if address < count else []
        wanted = [read_event(raw, address, scrub=1) for raw in values]
        self.stats[f"scrub_{table}_{'ue' if info >> 32 else 'ce'}"] += 1
        self.check(self.scrub and info in wanted,
                   f"{table} event {info:#x} without a lookup, expected one of {[hex(w) for w in wanted if w]}")

    async def drain(self):
        """Send every outstanding token and let the pipeline empty."""
        saved = self.slot_policy
        self.slot_policy = lambda bench: (TOKEN, token) if (token := bench.token_due()) else IDLE_SLOT
        while self.group_port or self.member_port or self.group_accepted > self.group_tokens or \
                self.member_accepted > self.member_tokens:
            await self.step()
        while self.posted_outstanding():
            await self.step()
        await self.run(12)
        self.slot_policy = saved


# --------------------------------------------------------------------- tables and traffic
class Groups:
    """Software's side: slot blocks written as posted member words and then committed to by a group entry, one-word
    member commits of live groups, and groups set to size 0, under the specification's software rules. A block
    goes back to the free list only once the commit that unlinks it has passed its token's stage by a margin,
    since no fence exists here."""

    def __init__(self, bench, sizes=(1, 2, 3, 4, 5, 7, 8, 16, 33, 64)):
        self.bench = bench
        self.sizes = sizes
        self.live = {}
        self.free = [True] * WORDS
        self.releases = []
        self.waiting = None

    def allocate(self, count):
        rng = self.bench.rng
        if count == 0:
            return 0
        start = rng.randrange(WORDS)
        for offset in range(WORDS):
            first = (start + offset) % WORDS
            if first + count <= WORDS and all(self.free[first:first + count]):
                for word in range(first, first + count):
                    self.free[word] = False
                return first
        return None

    def release(self, base, size):
        for word in range(base // 2, (base + size + 1) // 2):
            self.free[word] = True

    def random_word(self, size):
        rng = self.bench.rng
        return member_word(rng.getrandbits(20), rng.getrandbits(20), rng.getrandbits(24) if rng.random() < 0.2 else 0)

    def backdoor_group(self, group, size, words=None):
        """Load a group straight into both images (a new block, member words first)."""
        bench = self.bench
        first = self.allocate((size + 1) // 2) if words is None else words
        assert first is not None, "member table full"
        for word in range(first, first + (size + 1) // 2):
            bench.load_member(word, secded.encode(self.random_word(size)))
        bench.load_group(group, secded.encode(group_entry(2 * first, size)))
        self.live[group] = (2 * first, size)

    def start_block(self, group, size):
        """Post a new block for the group; its group commit follows once the words have landed."""
        bench = self.bench
        first = self.allocate((size + 1) // 2)
        if first is None:
            return False
        for word in range(first, first + (size + 1) // 2):
            bench.member_port.append((word, self.random_word(size), 0))
        self.waiting = (group, 2 * first, size)
        return True

    def member_commit(self, group):
        bench = self.bench
        base, size = self.live[group]
        word = bench.rng.randrange(base // 2, (base + size + 1) // 2)
        bench.member_port.append((word, self.random_word(size), 1))

    def tick(self, rate=0.05, member_share=0.4):
        bench = self.bench
        rng = bench.rng
        while self.releases and len(bench.group_token_cycles) > self.releases[0][0] and \
                bench.cycle > bench.group_token_cycles[self.releases[0][0]] + 8:
            self.release(*self.releases.pop(0)[1])
        if self.waiting is not None:
            # a commit joins only once every posted word before it has landed
            if bench.posted_outstanding() == 0:
                group, base, size = self.waiting
                bench.group_port.append((group, group_entry(base, size)))
                if group in self.live:
                    # released once this commit's token, behind every commit ahead of it, is past
                    self.releases.append((bench.group_accepted + len(bench.group_port) - 1, self.live[group]))
                self.live[group] = (base, size)
                self.waiting = None
            return
        if rng.random() >= rate:
            return
        sized = [group for group, (_, size) in self.live.items() if size]
        if sized and rng.random() < member_share:
            if bench.posted_outstanding() == 0:
                self.member_commit(rng.choice(sized))
            return
        group = rng.choice(sorted(self.live)) if self.live and rng.random() < 0.7 else rng.randrange(GROUPS)
        size = rng.choice(self.sizes) if rng.random() < 0.9 else 0
        self.start_block(group, size)

    def lookup(self, hot=()):
        """A lookup key: mostly live groups, some groups of size 0, some numbers past the table."""
        rng = self.bench.rng
        pick = rng.random()
        if GROUPS < GROUP_NUMBERS and pick < 0.07:
            group = rng.choice((GROUPS, GROUP_NUMBERS - 1, rng.randrange(GROUPS, GROUP_NUMBERS)))
        elif hot and pick < 0.45:
            group = rng.choice(hot)
        elif self.live and pick < 0.9:
            group = rng.choice(sorted(self.live))
        else:
            group = rng.randrange(GROUPS)
        mixed = rng.choice((0, 0xFFFF, rng.getrandbits(16))) if rng.random() < 0.1 else rng.getrandbits(16)
        return (group, mixed)


def traffic(groups, lookup_rate=0.9, token_rate=0.5, update_rate=0.05, hot=None):
    """Slot chooser: a token when commits wait (at token_rate), else a lookup (at lookup_rate), else a bubble."""

    def choose(bench):
        groups.tick(update_rate)
        rng = bench.rng
        if rng.random() < token_rate:
            token = bench.token_due()
            if token:
                return (TOKEN, token)
        if rng.random() < lookup_rate:
            return (LOOKUP, groups.lookup(hot() if hot else ()))
        return IDLE_SLOT

    return choose


async def load(bench, groups, plan):
    """Set groups up, {group: size}: by backdoor, or through the write ports as posted blocks and group commits."""
    if BACKDOOR:
        for group, size in plan.items():
            groups.backdoor_group(group, size)
        return
    saved = bench.slot_policy
    bench.slot_policy = lambda bench: (TOKEN, token) if (token := bench.token_due()) else IDLE_SLOT
    for group, size in plan.items():
        assert groups.start_block(group, size), "member table full"
        while groups.waiting is not None:
            groups.tick(0)
            await bench.step()
    await bench.drain()
    bench.slot_policy = saved


# --------------------------------------------------------------------- tests
async def start(dut, seed, garbage=True):
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    bench = Bench(dut, seed * 7919 + cocotb.RANDOM_SEED)
    await bench.reset(garbage=garbage)
    return bench


def edge_plan(bench):
    """Groups of sizes 1, 2, odd, 1,024 and at the end of both tables, the rest small."""
    rng = bench.rng
    plan = {}
    groups = rng.sample(range(1, GROUPS - 1), 12)
    for group, size in zip(groups, (333, 9, 7, 6, 5, 3, 2, 2, 1, 1, 0, 0)):
        plan[group] = size
    return plan


@cocotb.test()
async def sweep_and_empty_lookups(dut):
    """After the sweep every word is the zero codeword: every group in range is empty and every group number past
    the table is poisoned with a format event, in back-to-back lookups from the first cycle after the sweep."""
    bench = await start(dut, 11)
    bench.compare_images()
    groups = Groups(bench)
    bench.slot_policy = lambda bench: (LOOKUP, groups.lookup())
    await bench.run(400)
    await bench.drain()
    stats = bench.stats
    assert stats["lookups"] >= 380 and stats["resolved"] == 0, stats
    assert stats["empty"] + stats["poison"] == stats["lookups"], stats
    assert GROUPS == GROUP_NUMBERS or stats["format"] > 10, stats
    bench.finish()


@cocotb.test()
async def resolution_by_group_size(dut):
    """Lookups in every cycle through groups of sizes 1, 2, odd and 1,024, a group at the end of the group table
    whose block ends the member table, empty groups and group numbers past the table, with hashes 0, 0xFFFF and
    random ones."""
    bench = await start(dut, 17)
    groups = Groups(bench)
    # the largest group, and a block at the end of the member table for the last group number
    big = SIZE_MAX
    last = 3
    if BACKDOOR:
        groups.backdoor_group(0, big, words=0)
        groups.backdoor_group(GROUPS - 1, last, words=WORDS - (last + 1) // 2)
        # the other groups may share the largest one's block, which fills the smallest member table
        groups.free = [word < WORDS - 2 for word in range(WORDS)]
    else:
        assert SLOTS >= 2 * SIZE_MAX, "the write-port load needs room beside the largest group"
        for word in range((big + 1) // 2):
            groups.free[word] = False
        for word in range(WORDS - (last + 1) // 2, WORDS):
            groups.free[word] = False
        bench.member_port.extend((word, groups.random_word(0), 0) for word in range((big + 1) // 2))
        bench.member_port.extend((word, groups.random_word(0), 0) for word in range(WORDS - 2, WORDS))
        groups.waiting = (0, 0, big)
        while groups.waiting is not None:
            groups.tick(0)
            await bench.step()
        groups.waiting = (GROUPS - 1, 2 * (WORDS - 2), last)
        while groups.waiting is not None:
            groups.tick(0)
            await bench.step()
        await bench.drain()
    await load(bench, groups, edge_plan(bench))
    hot = [0, GROUPS - 1]

    def lookups(bench):
        rng = bench.rng
        if rng.random() < 0.3:
            return (LOOKUP, (rng.choice(hot), rng.choice((0, 1, 0x7FFF, 0x8000, 0xFFFE, 0xFFFF))))
        return (LOOKUP, groups.lookup(hot))

    bench.slot_policy = lookups
    await bench.run(3000)
    await bench.drain()
    stats = bench.stats
    assert stats["resolved"] > 2000 and stats["empty"] > 20, stats
    assert GROUPS == GROUP_NUMBERS or stats["format"] > 20, stats
    bench.compare_images()
    bench.finish()


@cocotb.test()
async def updates_against_lookups(dut):
    """Posted blocks, group commits and one-word member commits by token, with lookups in nearly every other
    cycle, so that member commits land between a lookup's group and member reads; then a burst of commits with
    no token until both commit ports hold back."""
    bench = await start(dut, 23)
    groups = Groups(bench)
    await load(bench, groups, edge_plan(bench))
    bench.slot_policy = traffic(groups, lookup_rate=0.95, token_rate=0.6, update_rate=0.25)
    await bench.run(2500)
    while groups.waiting is not None:
        await bench.step()

    # full commit queues: the ports refuse a fifth commit until tokens come
    bench.slot_policy = lambda bench: (LOOKUP, groups.lookup())
    await bench.drain()
    sized = [group for group, (_, size) in groups.live.items() if size]
    for _ in range(COMMIT_QUEUE + 2):
        base, size = groups.live[sized[0]]
        bench.group_port.append((sized[0], group_entry(base, size)))
        groups.member_commit(bench.rng.choice(sized))
    await bench.run(30)
    assert len(bench.group_port) == 2 and len(bench.member_port) == 2, "a commit port took more than its queue"
    bench.slot_policy = traffic(groups, lookup_rate=0.95, token_rate=0.6, update_rate=0.25)
    await bench.run(500)
    await bench.drain()
    stats = bench.stats
    dut._log.info("stats %s", dict(stats))
    assert stats["group_tokens"] > 60 and stats["member_tokens"] > 40 and stats["posted_landed"] > 200, stats
    assert stats["member_commit_between_reads"] > 10 and stats["resolved"] > 1000, stats
    bench.compare_images()
    bench.finish()


@cocotb.test()
async def ecc_errors(dut):
    """Single and double bit errors planted in group entries and member words: corrected answers and events,
    poison on an uncorrectable entry or word, and an uncorrectable member word repaired by a committed write."""
    bench = await start(dut, 41)
    rng = bench.rng
    groups = Groups(bench)
    await load(bench, groups, edge_plan(bench))
    focus = []
    bench.slot_policy = traffic(groups, lookup_rate=0.9, token_rate=0.5, update_rate=0.05, hot=lambda: focus)
    for _ in range(120):
        group = rng.choice([group for group, (_, size) in groups.live.items() if size])
        base, size = groups.live[group]
        mask = sum(1 << bit for bit in rng.sample(range(72), rng.choice((1, 1, 2))))
        if rng.random() < 0.4:
            bench.backdoor.append(lambda group=group, mask=mask:
                                  bench.load_group(group, bench.model.group[group] ^ mask))
        else:
            word = rng.randrange(base // 2, (base + size + 1) // 2)
            bench.backdoor.append(lambda word=word, mask=mask:
                                  bench.load_member(word, bench.model.member[word] ^ mask))
            if bin(mask).count("1") == 2 and rng.random() < 0.3 and bench.posted_outstanding() == 0:
                # an uncorrectable word repaired by a committed write of both its slots
                bench.member_port.append((word, groups.random_word(size), 1))
        focus[:] = [group]
        await bench.run(rng.randrange(20, 50))
        # the words and entries damaged so far are rewritten now and then, as software would
        if rng.random() < 0.2:
            await bench.drain()
            for address, raw in enumerate(bench.model.group):
                if read_event(raw, address) is not None:
                    entry = group_entry(*groups.live[address]) if address in groups.live else 0
                    bench.group_port.append((address, entry))
            await bench.drain()
    await bench.drain()
    stats = bench.stats
    assert stats["lookup_group_ce"] > 20 and stats["lookup_member_ce"] > 20, stats
    assert stats["lookup_group_ue"] > 10 and stats["lookup_member_ue"] > 10 and stats["poison"] > 100, stats
    bench.compare_images()
    bench.finish()


async def scrub_passes(bench, count):
    """Run until both scrubbers have reported count passes."""
    passes = [0, 0]
    while min(passes) < count:
        await bench.step()
        value = int(bench.dut.ecmp_scrub_pass.value)
        passes[0] += value & 1
        passes[1] += value >> 1


@cocotb.test()
async def scrubbing(dut):
    """Scrubbers read in free cycles, report with the scrub flag, repair corrected words, leave uncorrectable ones
    alone, and drop a repair when a commit or a posted word wrote the word after the scrub read."""
    bench = await start(dut, 67)
    bench.scrub = True
    rng = bench.rng
    groups = Groups(bench)
    await load(bench, groups, edge_plan(bench))
    bench.slot_policy = traffic(groups, lookup_rate=0.7, token_rate=0.6, update_rate=0.2)
    dut.ecmp_scrub_interval.value = 1
    member_scrub = dut.u_member.u_scrub
    group_scrub = dut.u_group.u_scrub
    for _ in range(150):
        if rng.random() < 0.4:
            group = rng.randrange(GROUPS)
            if read_event(bench.model.group[group], group) is None:
                mask = sum(1 << bit for bit in rng.sample(range(72), 1 if rng.random() < 0.8 else 2))
                bench.backdoor.append(lambda group=group, mask=mask:
                                      bench.load_group(group, bench.model.group[group] ^ mask))
        else:
            word = rng.randrange(WORDS)
            if read_event(bench.model.member[word], word) is None:
                mask = sum(1 << bit for bit in rng.sample(range(72), 1 if rng.random() < 0.8 else 2))
                bench.backdoor.append(lambda word=word, mask=mask:
                                      bench.load_member(word, bench.model.member[word] ^ mask))
        await bench.run(rng.randrange(5, 30))

    # races: damaged words just ahead of each scrubber, rewritten by commits whose tokens come at random
    await bench.drain()
    sized = [group for group, (_, size) in groups.live.items() if size]

    def racing(bench):
        rng = bench.rng
        if not bench.member_port and not bench.model.member_commits:
            # a commit to any word, or a posted word to a free one
            word = (int(member_scrub.scrub_scan_q.value) + rng.randrange(3)) % WORDS
            commit = rng.random() < 0.5 or not groups.free[word]
            if read_event(bench.model.member[word], word) is None:
                bench.load_member(word, bench.model.member[word] ^ 1 << rng.randrange(72))
            bench.member_port.append((word, groups.random_word(0), int(commit)))
        if not bench.group_port and not bench.model.group_commits:
            group = (int(group_scrub.scrub_scan_q.value) + rng.randrange(3)) % GROUPS
            if read_event(bench.model.group[group], group) is None:
                bench.load_group(group, bench.model.group[group] ^ 1 << rng.randrange(72))
            entry = group_entry(*groups.live[group]) if group in groups.live else 0
            bench.group_port.append((group, entry))
        if rng.random() < 0.3:
            token = bench.token_due()
            if token:
                return (TOKEN, token)
        if rng.random() < 0.4:
            return (LOOKUP, (rng.choice(sized), rng.getrandbits(16)))
        return IDLE_SLOT

    bench.slot_policy = racing
    for _ in range(6000):
        await bench.step()
        for name, walker in (("group", group_scrub), ("member", member_scrub)):
            if int(walker.scrub_hit_now.value) and (int(walker.scrub_inflight_q.value)
                                                    or int(walker.scrub_wb_q.value)):
                bench.stats[f"stale_{name}"] += 1
        if bench.stats["stale_group"] >= 10 and bench.stats["stale_member"] >= 10:
            break
    await bench.drain()

    # A scrub read beside a lookup past the group table: the lookup's format event goes first and the
    # scrubber's follows in the next cycle without a lookup event.
    if GROUPS < GROUP_NUMBERS:
        bench.slot_policy = lambda bench: (LOOKUP, (bench.rng.randrange(GROUPS, GROUP_NUMBERS), 0)) \
            if bench.rng.random() < 0.8 else IDLE_SLOT
        held = 0
        for _ in range(40):
            group = (int(group_scrub.scrub_scan_q.value) + rng.randrange(2, 6)) % GROUPS
            if read_event(bench.model.group[group], group) is None:
                bench.load_group(group, bench.model.group[group] ^ 1 << rng.randrange(72))
            for _ in range(10):
                await bench.step()
                held += int(dut.ecmp_gscrub_held_q.value)
        assert held >= 5, f"a scrub event waited behind a format event in only {held} cycles"
        bench.stats["scrub_event_held"] += held

    bench.slot_policy = traffic(groups, lookup_rate=0.5, token_rate=0.6, update_rate=0.0)
    await scrub_passes(bench, 2)
    dut.ecmp_scrub_interval.value = 0
    await bench.drain()
    bench.model.scrub_all()
    bench.compare_images()
    stats = bench.stats
    dut._log.info("scrub stats %s", dict(stats))
    assert stats["scrub_group_ce"] > 20 and stats["scrub_member_ce"] > 20, stats
    assert stats["scrub_group_ue"] > 3 and stats["scrub_member_ue"] > 3, stats
    assert stats["stale_group"] >= 10 and stats["stale_member"] >= 10, "too few scrub reads overtaken by a write"
    bench.finish()


@cocotb.test()
async def scrub_passes_clean(dut):
    """With no damaged word, both scrubbers complete passes beside lookups and updates, report no event and change
    no word (this one needs no backdoor, so it also runs on the macro models)."""
    bench = await start(dut, 71)
    bench.scrub = True
    groups = Groups(bench)
    await load(bench, groups, edge_plan(bench))
    bench.slot_policy = traffic(groups, lookup_rate=0.6, token_rate=0.6, update_rate=0.1)
    dut.ecmp_scrub_interval.value = 1
    passes = [0, 0]
    for _ in range(8 * (GROUPS + WORDS)):
        await bench.step()
        value = int(dut.ecmp_scrub_pass.value)
        passes[0] += value & 1
        passes[1] += value >> 1
        if min(passes) >= 2:
            break
    assert min(passes) >= 2, f"passes {passes}"
    dut.ecmp_scrub_interval.value = 0
    await bench.drain()
    stats = bench.stats
    assert not any(key.startswith("scrub_") for key in stats), stats
    assert stats["resolved"] > 500 and stats["posted_landed"] > 50, stats
    bench.compare_images()
    bench.finish()


def scrubber_probe(dut):
    probe = {}
    for name, table in (("group", dut.u_group), ("member", dut.u_member)):
        probe[name] = (int(table.table_scrub_req.value), int(table.table_scrub_grant.value),
                       int(table.table_scrub_write.value), int(table.table_scrub_req_addr.value),
                       int(table.table_scrub_aged.value))
    probe["pass"] = int(dut.ecmp_scrub_pass.value)
    probe["landed"] = int(dut.ecmp_posted_landed.value)
    return probe


@cocotb.test()
async def scrub_aged_under_posted_stream(dut):
    """Keys in every slot but the forced bubbles, a posted member word offered in every cycle and group and member
    commits whose tokens take the bubbles: once updates have taken four free cycles from a waiting scrub access,
    the posted head waits and the commit ports hold commits back, so each access is made within 9 x (BUBBLE + 1)
    + s cycles, planted errors are repaired within 4 more cycles of their reads, and no posted word is lost."""
    bench = await start(dut, 97)
    bench.scrub = True
    rng = bench.rng
    groups = Groups(bench, sizes=(2, 4, 6))
    plan = {group: rng.choice((1, 2, 3, 4)) for group in rng.sample(range(GROUPS), 8)}
    held = 0
    await load(bench, groups, plan)
    bubble = 3
    bounds = {"group": AGED_WAIT_SLOTS * (bubble + 1) + GROUP_STAGE,
              "member": AGED_WAIT_SLOTS * (bubble + 1) + MEMBER_STAGE}
    reach = {"group": min(GROUPS, 160), "member": min(WORDS, 160)}
    planted = {"group": {}, "member": {}}
    for name in planted:
        for address in (5, reach[name] // 2, reach[name] - 3):
            while (name == "group" and address in groups.live) or (name == "member" and not groups.free[address]):
                address += 1
            planted[name][address] = 1 << rng.randrange(72)
    for address, mask in planted["group"].items():
        bench.load_group(address, bench.model.group[address] ^ mask)
    for address, mask in planted["member"].items():
        bench.load_member(address, bench.model.member[address] ^ mask)
        groups.free[address] = False
    stream = [word for word in range(WORDS) if groups.free[word]][:64]
    for word in stream:
        groups.free[word] = False

    gaps = IntakeGaps(bubble)

    def policy(bench):
        if bench.cycle > 0:
            gaps.decide(bench.cycle - 1, bench.last_waiting)
        # A steady posted stream into free words, one-word commits now and then, and a group commit of an
        # unchanged entry always on offer. None of these commits links a posted word, so none waits for one.
        if len(bench.member_port) < 2:
            if bench.rng.random() < 0.08:
                groups.member_commit(bench.rng.choice(sorted(groups.live)))
            else:
                bench.member_port.append((bench.rng.choice(stream), groups.random_word(0), 0))
        if not bench.group_port:
            group = bench.rng.choice(sorted(groups.live))
            bench.group_port.append((group, group_entry(*groups.live[group])))
        if not gaps.gap(bench.cycle, GROUP_STAGE):
            return (LOOKUP, groups.lookup())
        token = bench.token_due()
        return (TOKEN, token) if token else IDLE_SLOT

    bench.slot_policy = policy
    bench.probe = lambda: scrubber_probe(dut)
    dut.ecmp_scrub_interval.value = 1
    watches = {name: AgedScrubWatch(name, bounds[name], planted[name], reach[name] - 1) for name in planted}
    aged = {"group": 0, "member": 0}
    limit = (AGED_WAIT_SLOTS * (bubble + 1) + MEMBER_STAGE + 4) * (max(reach.values()) + 12) + 400
    for _ in range(limit):
        await bench.step()
        number = bench.cycle - 1
        seen = bench.probed
        held += bool(bench.group_port) and not int(dut.ecmp_grp_wr_ready.value) and \
            len(bench.model.group_commits) < COMMIT_QUEUE
        for name, watch in watches.items():
            *access, is_aged = seen[name]
            if watch.observe(number, *access):
                aged[name] += is_aged
        if all(watch.done for watch in watches.values()):
            break
    bench.probe = None
    done = {name: watch.done for name, watch in watches.items()}
    assert all(done.values()), f"the scrubbers did not reach the end of the range: {done}"
    for name, watch in watches.items():
        assert watch.repaired == set(planted[name]), f"{name}: repaired {watch.repaired} of {set(planted[name])}"
    assert aged["member"] > 0 and aged["group"] > 0, f"aged accesses {aged}"
    dut.ecmp_scrub_interval.value = 0
    await bench.drain()
    for address in planted["group"]:
        bench.model.write_group(address, scrubbed(bench.model.group[address]))
    for address in planted["member"]:
        bench.model.write_member(address, scrubbed(bench.model.member[address]))
    bench.compare_images()
    dut._log.info("longest waits %s, aged accesses %s, posted words landed %d",
                  {name: watch.longest for name, watch in watches.items()}, aged, bench.stats["posted_landed"])
    assert bench.stats["posted_landed"] > 500, bench.stats
    assert held > 0, "the group port never held a commit back for the scrubber"
    bench.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with commits and posted words queued and lookups in flight; a group commit and a posted word offered in
    the first cycle after reset are taken, the sweep clears both tables, the posted word lands after it and the
    commit by token, and lookups run from the first cycle after the sweep."""
    bench = await start(dut, 53)
    groups = Groups(bench)
    await load(bench, groups, edge_plan(bench))
    bench.slot_policy = traffic(groups, lookup_rate=0.9, token_rate=0.2, update_rate=0.5)
    await bench.run(200)
    for _ in range(4):
        bench.group_port.append((1, group_entry(0, 2)))
    bench.member_port.extend((word, groups.random_word(0), 0) for word in range(8))
    await bench.run(3)
    word = WORDS - 1
    first = ((GROUPS - 1, group_entry(2 * word, 2)), (word, member_word(0x12345, 0x6789A), 0))
    await bench.reset(garbage=False, first_writes=first)
    bench.stats.clear()
    groups = Groups(bench)
    groups.live[GROUPS - 1] = (2 * word, 2)
    groups.free[word] = False

    def first_lookups(bench):
        token = bench.token_due() if bench.posted_outstanding() == 0 else None
        return (TOKEN, token) if token else (LOOKUP, groups.lookup([GROUPS - 1]))

    bench.slot_policy = first_lookups
    await bench.run(100)
    await bench.drain()
    assert bench.stats["posted_landed"] == 1 and bench.stats["group_tokens"] == 1, bench.stats
    assert bench.stats["resolved"] > 30, bench.stats
    bench.compare_images()
    await load(bench, groups, edge_plan(bench))
    bench.slot_policy = traffic(groups, lookup_rate=0.9, token_rate=0.5, update_rate=0.2)
    await bench.run(500)
    await bench.drain()
    bench.compare_images()
    bench.finish()


@cocotb.test()
async def commit_ports_after_scrub_turned_off(dut):
    """SCRUB is written to 0 while an aged scrub access waits in the group table, and later while one waits in
    the member table. The read is no longer due, so nothing holds either commit port: the commits waiting at the
    ports are taken and land, and a batch of twice the queue's depth on each port follows within a bound. Each
    time scrubbing is turned on again, both scrubbers make their accesses and updates still pass."""
    bench = await start(dut, 103)
    bench.scrub = True
    rng = bench.rng
    groups = Groups(bench, sizes=(2, 4, 6))
    plan = {group: rng.choice((1, 2, 3, 4)) for group in rng.sample(range(GROUPS), 8)}
    await load(bench, groups, plan)
    bubble = 3
    stream = [word for word in range(WORDS) if groups.free[word]][:64]
    for word in stream:
        groups.free[word] = False
    gaps = IntakeGaps(bubble)
    feed = {"on": True}

    def group_commit():
        group = rng.choice(sorted(groups.live))
        bench.group_port.append((group, group_entry(*groups.live[group])))

    def policy(bench):
        if bench.cycle > 0:
            gaps.decide(bench.cycle - 1, bench.last_waiting)
        # posted words into free words and commits that link none of them, as in the posted-stream test
        if feed["on"]:
            if len(bench.member_port) < 2:
                if rng.random() < 0.08:
                    groups.member_commit(rng.choice(sorted(groups.live)))
                else:
                    bench.member_port.append((rng.choice(stream), groups.random_word(0), 0))
            if not bench.group_port:
                group_commit()
        if not gaps.gap(bench.cycle, GROUP_STAGE):
            return (LOOKUP, groups.lookup())
        token = bench.token_due()
        return (TOKEN, token) if token else IDLE_SLOT

    def settled():
        return not (bench.group_port or bench.member_port or bench.model.group_commits or
                    bench.model.member_commits or bench.posted_outstanding() or
                    bench.group_accepted > bench.group_tokens or bench.member_accepted > bench.member_tokens)

    bench.slot_policy = policy
    bench.probe = lambda: scrubber_probe(dut)
    batch = 2 * COMMIT_QUEUE
    limit = 16 * (2 * batch + POSTED_QUEUE) * (bubble + 1)
    stalls = []
    for name in ("group", "member"):
        feed["on"] = True
        dut.ecmp_scrub_interval.value = 1
        grants = {"group": 0, "member": 0}
        found = False
        for _ in range(6000):
            await bench.step()
            for table in grants:
                grants[table] += bench.probed[table][1]
            request, grant, write, _, aged = bench.probed[name]
            if request and aged and not grant and not write and min(grants.values()) >= 4:
                found = True
                break
        assert found, f"no aged {name} scrub read waited, accesses {grants}"
        dut.ecmp_scrub_interval.value = 0
        waiting = (len(bench.group_port), len(bench.member_port))

        # the writes at the ports, then a batch of commits on each port
        feed["on"] = False
        for _ in range(batch):
            group_commit()
            groups.member_commit(rng.choice(sorted(groups.live)))
        groups_before, members_before = bench.stats["group_tokens"], bench.stats["member_tokens"]
        closed = 0
        for _ in range(limit):
            if settled():
                break
            await bench.step()
            closed += not int(dut.ecmp_grp_wr_ready.value) or not int(dut.ecmp_mbr_wr_ready.value)
        if not settled():
            stalls.append(
                f"scrubbing turned off with an aged {name} access: {bench.stats['group_tokens'] - groups_before} "
                f"group and {bench.stats['member_tokens'] - members_before} member commits landed in {limit} "
                f"cycles, {len(bench.group_port)} group and {len(bench.member_port)} member writes still offered "
                f"(offered when turned off: {waiting}), a port closed in {closed} cycles")
            dut._log.error(stalls[-1])
    assert not stalls, "; ".join(stalls)
    bench.probe = None
    await bench.drain()
    bench.compare_images()
    bench.finish()

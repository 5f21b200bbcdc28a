"""Unit tests of om_acl against the reference model in acl_model.py.

The bench drives one pipeline slot per cycle at stage 1 (a classified key, a commit token, or a cycle with
neither) and follows every key through the model at its root read (stage 2), its level reads (stage 7 + 5 l) and
its rule read (stage 47), so that commits and posted writes land between a key's reads as they do in the pipeline.
A token's bit for a RAM acts in the cycle in which the token is at that RAM's read stage. The five-tuple reaches the
cut stage of each level (10 + 5 l) and the rule compare (stage 50) from the slot history, as the context pipeline
brings it. Tables are loaded through the RAM wrappers' arrays, except where a test loads them through the write
ports.
"""

import os
from collections import Counter, deque

import cocotb
import cocotb.utils
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from tb.slot_bench import SlotBench

from acl_model import (DPORT, DST, ERRK_CORRECTED, ERRK_FORMAT, LEVELS, MATCH, NO_MATCH, NONE, PROTO, ROOT_ENTRIES,
                       ROOT_RAM, RULE_RAM, SPORT, SRC, AclModel, Key, corrected, descriptor, encode_words, event_info,
                       leaf_word, node_word, normalize, read_event, ref_empty, ref_leaf, ref_node, root_entry, rule_row)

WORD_BITS = int(os.environ.get("ACL_WORD_BITS", "10"))
ROW_BITS = int(os.environ.get("ACL_ROW_BITS", "9"))
BACKDOOR = os.environ.get("ACL_BACKDOOR", "1") == "1"
WORDS = 1 << WORD_BITS
ROWS = 1 << ROW_BITS
CLOCK_PS = 2500
COMMIT_QUEUE = 4
POSTED_QUEUE = 8
INFO_BITS = 34
INFO_MASK = (1 << INFO_BITS) - 1
SCRUB_WINDOW = 96
SWEEP_CYCLES = max(WORDS, ROWS, ROOT_ENTRIES)

# Stages of the specification's ACL timing. The slot in stage 1 in cycle t is in stage n in cycle t + n - 1.
ROOT_STAGE = 2
LEVEL0_STAGE = 7
LEVEL_CYCLES = 5
RULE_STAGE = 47
ANSWER_STAGE = 54
# stages of the unit's own interface: the cut of level l, the compare, and the error events
CUT_STAGE = 10
COMPARE_STAGE = 50
ROOT_EVENT_STAGE = 6
LEVEL_EVENT_STAGE = 12
RULE_EVENT_STAGE = 52

IDLE, LOOKUP, TOKEN = "idle", "lookup", "token"
IDLE_SLOT = (IDLE, None)
RAMS = 10


def level_stage(level, base=LEVEL0_STAGE):
    return base + LEVEL_CYCLES * level


def ram_codewords(ram):
    return 1 if ram == ROOT_RAM else 6 if ram == RULE_RAM else 4


def ram_words(ram):
    return ROOT_ENTRIES if ram == ROOT_RAM else 16 * ROWS if ram == RULE_RAM else WORDS


class Bench(SlotBench):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.model = AclModel(WORD_BITS, ROW_BITS)
        self.walks = {}
        self.root_port = deque()
        self.word_port = deque()
        self.rule_port = deque()
        self.slot_policy = None
        self.history = {}
        self.answers = []
        self.reset_counts()

    def reset_counts(self):
        self.accepted = [0] * RAMS
        self.tokens = [0] * RAMS
        self.posted_accepted = [0] * RAMS
        self.posted_landed = [0] * RAMS

    def reset_bench_state(self):
        self.slots.clear()
        self.walks.clear()
        self.expected.clear()
        self.root_port.clear()
        self.word_port.clear()
        self.rule_port.clear()
        self.backdoor.clear()
        self.history.clear()
        self.answers.clear()
        self.reset_counts()

    def idle_inputs(self):
        dut = self.dut
        rng = self.rng
        dut.acl_classify_s1.value = 0
        dut.acl_family_s1.value = rng.getrandbits(1)
        dut.acl_number_s1.value = rng.getrandbits(6)
        dut.acl_tok_root_s1.value = 0
        dut.acl_tok_level_early.value = 0
        dut.acl_tok_rule_s46.value = 0
        for name, width in (("src", 128), ("dst", 128), ("sport", 16), ("dport", 16), ("proto", 8)):
            getattr(dut, f"acl_{name}_cut").value = rng.getrandbits(LEVELS * width)
            getattr(dut, f"acl_{name}_s49").value = rng.getrandbits(width)
        dut.acl_root_wr_valid.value = 0
        dut.acl_root_wr_index.value = 0
        dut.acl_root_wr_data.value = 0
        dut.acl_word_wr_valid.value = 0
        dut.acl_word_wr_level.value = 0
        dut.acl_word_wr_word.value = 0
        dut.acl_word_wr_data.value = 0
        dut.acl_word_wr_commit.value = 0
        dut.acl_rule_wr_valid.value = 0
        dut.acl_rule_wr_addr.value = 0
        dut.acl_rule_wr_data.value = 0
        dut.acl_rule_wr_commit.value = 0
        dut.acl_scrub_interval.value = 0

    # ----------------------------------------------------------------- reset and sweep
    async def reset(self, garbage=True, first_writes=False, hold=3):
        """Reset, with junk planted in every RAM that the sweep must clear. With first_writes, a root commit, a
        posted word and a posted row are offered in the first cycle after reset."""
        dut = self.dut
        self.idle_inputs()
        dut.rst_n.value = 0
        await Timer(hold * CLOCK_PS, unit="ps")
        await ReadOnly()
        for name in ("root", "word", "rule"):
            assert int(getattr(dut, f"acl_{name}_wr_ready").value) == 0, f"{name} port ready in reset"
        assert int(dut.acl_init_done.value) == 0, "init done in reset"
        assert int(dut.acl_status_s54.value) == 0 and int(dut.acl_err_valid.value) == 0, "outputs in reset"
        await Timer(1, unit="ps")
        if garbage and BACKDOOR:
            for ram in range(RAMS):
                for _ in range(8):
                    address = self.rng.randrange(ram_words(ram))
                    self.handle(ram, address).value = self.rng.getrandbits(72 * ram_codewords(ram))
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        released = cocotb.utils.get_sim_time(unit="ps")
        self.model.reset()
        self.reset_bench_state()
        if first_writes:
            self.root_port.append((5, root_entry(ref_leaf(WORDS - 1, 0), 7, catch=0x1234)))
            self.word_port.append((7, WORDS - 1, leaf_word([descriptor(ROWS - 1, 15, 1)]), 0))
            self.rule_port.append(((ROWS - 1) * 16 + 15, rule_row(0x4321), 0))
        self.drive_ports()
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("root", "word", "rule"):
            assert int(getattr(dut, f"acl_{name}_wr_ready").value) == 1, f"{name} port not ready after reset"
        assert int(dut.acl_init_done.value) == 0, "init done at the start of the sweep"
        started = cocotb.utils.get_sim_time(unit="ps")
        if first_writes:
            self.handshake(1, 1, 1)
            await RisingEdge(dut.clk)
            self.drive_ports()
            await ReadOnly()
            assert int(dut.acl_write_waiting.value) == 1, "first writes not waiting"
        # Posted writes land in a RAM once its own sweep is done, which can be before the others end.
        cycles = 1
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycles += 1
            if int(dut.acl_init_done.value):
                break
            assert cycles <= SWEEP_CYCLES + 1, f"sweep not done after {cycles} cycles"
            landed = int(dut.acl_posted_landed.value)
            for index in range(LEVELS + 1):
                if landed >> index & 1:
                    ram = 1 + index
                    depth = ROWS if ram == RULE_RAM else WORDS
                    elapsed = (cocotb.utils.get_sim_time(unit="ps") - released) // CLOCK_PS
                    assert elapsed >= depth, f"RAM {ram}: posted write landed {elapsed} cycles after reset"
                    self.model.land(ram)
                    self.posted_landed[ram] += 1
        dut._log.info("clearing sweep took %d cycles", cycles)
        assert (cocotb.utils.get_sim_time(unit="ps") - started) // CLOCK_PS <= SWEEP_CYCLES + 1
        await Timer(1, unit="ps")
        self.cycle = 0

    # ----------------------------------------------------------------- backdoor
    def handle(self, ram, address):
        dut = self.dut
        if ram == ROOT_RAM:
            return dut.u_root.g_bank[0].u_ram.mem[address]
        if ram == RULE_RAM:
            return dut.u_rules.u_table.g_bank[address % 16].u_ram.mem[address // 16]
        return dut.g_level[ram - 1].u_level.u_table.g_bank[0].u_ram.mem[address]

    def record(self, ram, address, raw):
        if self.scrub:
            self.history.setdefault((ram, address), []).append((self.cycle, raw))

    def load(self, ram, address, data=None, raw=None):
        """Write a word into the RAM and the model alike, by data or as raw codewords."""
        if raw is None:
            raw = encode_words(data, ram_codewords(ram))
        self.handle(ram, address).value = raw
        self.model.write(ram, address, raw)
        self.record(ram, address, raw)

    def flip(self, ram, address, bits):
        """Damage a stored word: bits is a list of bit positions of the stored codewords."""
        raw = self.model.read(ram, address)
        for bit in bits:
            raw ^= 1 << bit
        self.load(ram, address, raw=raw)

    def compare_images(self, scrubbed=False):
        if not BACKDOOR:
            return
        bad = 0
        for ram in range(RAMS):
            for address in range(ram_words(ram)):
                want = self.model.read(ram, address)
                if scrubbed:
                    want = corrected(want, ram_codewords(ram))
                value = self.handle(ram, address).value
                if not value.is_resolvable or int(value) != want:
                    bad += 1
                    if bad < 6:
                        self.dut._log.error("RAM %d word %d holds %s, model %x", ram, address, value, want)
        assert bad == 0, f"{bad} words differ from the model"

    # ----------------------------------------------------------------- one cycle
    def drive_ports(self):
        dut = self.dut
        rng = self.rng
        if self.root_port:
            index, data = self.root_port[0]
            dut.acl_root_wr_valid.value = 1
            dut.acl_root_wr_index.value = index
            dut.acl_root_wr_data.value = data
        else:
            dut.acl_root_wr_valid.value = 0
            dut.acl_root_wr_index.value = rng.getrandbits(7)
            dut.acl_root_wr_data.value = rng.getrandbits(64)
        if self.word_port:
            level, word, data, commit = self.word_port[0]
            dut.acl_word_wr_valid.value = 1
            dut.acl_word_wr_level.value = level
            dut.acl_word_wr_word.value = word
            dut.acl_word_wr_data.value = data
            dut.acl_word_wr_commit.value = commit
        else:
            dut.acl_word_wr_valid.value = 0
            dut.acl_word_wr_level.value = rng.getrandbits(3)
            dut.acl_word_wr_word.value = rng.getrandbits(10)
            dut.acl_word_wr_data.value = rng.getrandbits(256)
            dut.acl_word_wr_commit.value = rng.getrandbits(1)
        if self.rule_port:
            address, data, commit = self.rule_port[0]
            dut.acl_rule_wr_valid.value = 1
            dut.acl_rule_wr_addr.value = address
            dut.acl_rule_wr_data.value = data
            dut.acl_rule_wr_commit.value = commit
        else:
            dut.acl_rule_wr_valid.value = 0
            dut.acl_rule_wr_addr.value = rng.getrandbits(13)
            dut.acl_rule_wr_data.value = rng.getrandbits(384)
            dut.acl_rule_wr_commit.value = rng.getrandbits(1)

    def handshake(self, root_ready, word_ready, rule_ready):
        """Take the port heads that transfer in this cycle into the model's queues."""
        if self.root_port and root_ready:
            index, data = self.root_port.popleft()
            self.model.push(ROOT_RAM, index, data, True)
            self.accepted[ROOT_RAM] += 1
        if self.word_port and word_ready:
            level, word, data, commit = self.word_port.popleft()
            self.model.push(1 + level, word, data, commit)
            if commit:
                self.accepted[1 + level] += 1
            else:
                self.posted_accepted[1 + level] += 1
        if self.rule_port and rule_ready:
            address, data, commit = self.rule_port.popleft()
            self.model.push(RULE_RAM, address, data, commit)
            if commit:
                self.accepted[RULE_RAM] += 1
            else:
                self.posted_accepted[RULE_RAM] += 1

    def token_due(self):
        """The RAMs with a commit that no token has taken yet, or None."""
        rams = frozenset(ram for ram in range(RAMS) if self.accepted[ram] > self.tokens[ram])
        if not rams:
            return None
        for ram in rams:
            self.tokens[ram] += 1
        return rams

    def posted_outstanding(self):
        queued = sum(1 for entry in self.word_port if not entry[3]) + sum(1 for entry in self.rule_port
                                                                           if not entry[2])
        return queued + sum(self.posted_accepted) - sum(self.posted_landed)

    def slot_at(self, stage, cycle=None):
        return self.slots.get((self.cycle if cycle is None else cycle) - stage + 1, IDLE_SLOT)

    def drive_slots(self):
        dut = self.dut
        rng = self.rng
        kind, payload = self.slot_at(1)
        dut.acl_classify_s1.value = int(kind == LOOKUP)
        dut.acl_family_s1.value = payload.family if kind == LOOKUP else rng.getrandbits(1)
        dut.acl_number_s1.value = payload.number if kind == LOOKUP else rng.getrandbits(6)

        def token_bit(stage, ram):
            kind, payload = self.slot_at(stage)
            return int(kind == TOKEN and ram in payload)

        # the strobes come a stage ahead of each RAM's stage
        dut.acl_tok_root_s1.value = token_bit(ROOT_STAGE - 1, ROOT_RAM)
        dut.acl_tok_level_early.value = sum(token_bit(level_stage(level) - 1, 1 + level) << level
                                            for level in range(LEVELS))
        dut.acl_tok_rule_s46.value = token_bit(RULE_STAGE - 1, RULE_RAM)
        fields = {"src": [], "dst": [], "sport": [], "dport": [], "proto": []}
        widths = {"src": 128, "dst": 128, "sport": 16, "dport": 16, "proto": 8}
        for level in range(LEVELS):
            kind, payload = self.slot_at(level_stage(level, CUT_STAGE))
            for name in fields:
                value = getattr(payload, name) if kind == LOOKUP else rng.getrandbits(widths[name])
                fields[name].append(value)
        for name, values in fields.items():
            getattr(dut, f"acl_{name}_cut").value = sum(value << (widths[name] * index)
                                                        for index, value in enumerate(values))
        # the compare fields come a stage ahead too
        kind, payload = self.slot_at(COMPARE_STAGE - 1)
        for name, width in widths.items():
            getattr(dut, f"acl_{name}_s49").value = getattr(payload, name) if kind == LOOKUP else \
                rng.getrandbits(width)

    async def step(self):
        dut = self.dut
        t = self.cycle
        slot = self.slot_policy(self) if self.slot_policy else IDLE_SLOT
        self.slots[t] = slot
        self.drive_slots()
        self.drive_ports()
        self.apply_backdoor()

        await ReadOnly()
        status = int(dut.acl_status_s54.value)
        rule = int(dut.acl_rule_s54.value)
        err_valid = int(dut.acl_err_valid.value)
        err_info = int(dut.acl_err_info.value)
        ready = (int(dut.acl_root_wr_ready.value), int(dut.acl_word_wr_ready.value),
                 int(dut.acl_rule_wr_ready.value))
        landed = int(dut.acl_posted_landed.value)
        waiting = int(dut.acl_write_waiting.value)
        self.last_waiting = waiting
        if self.probe is not None:
            self.probed = self.probe()

        # handshakes against the queues before this cycle's transfers
        if not self.scrub:
            if self.root_port:
                queued = len(self.model.commits[ROOT_RAM])
                self.check(ready[0] == int(queued < COMMIT_QUEUE), f"root port ready {ready[0]}, {queued} queued")
            if self.word_port:
                level, _, _, commit = self.word_port[0]
                queued = len((self.model.commits if commit else self.model.posted)[1 + level])
                limit = COMMIT_QUEUE if commit else POSTED_QUEUE
                self.check(ready[1] == int(queued < limit), f"word port ready {ready[1]}, {queued} queued")
            if self.rule_port:
                commit = self.rule_port[0][2]
                queued = len((self.model.commits if commit else self.model.posted)[RULE_RAM])
                limit = COMMIT_QUEUE if commit else POSTED_QUEUE
                self.check(ready[2] == int(queued < limit), f"rule port ready {ready[2]}, {queued} queued")
            busy = any(self.model.commits[ram] or self.model.posted[ram] for ram in range(RAMS))
            self.check(waiting == int(busy), f"write_waiting {waiting}, writes queued {busy}")

        # model, RAM by RAM at its read stage
        reads = set()
        kind, payload = self.slot_at(ROOT_STAGE)
        if kind == LOOKUP:
            walk = self.model.walk(payload)
            self.walks[t - ROOT_STAGE + 1] = walk
            walk.root(self.model)
        elif kind == TOKEN and ROOT_RAM in payload:
            address = self.model.token(ROOT_RAM)
            self.record(ROOT_RAM, address, self.model.read(ROOT_RAM, address))
            self.stats["tokens_root"] += 1
        for level in range(LEVELS):
            stage = level_stage(level)
            kind, payload = self.slot_at(stage)
            ram = 1 + level
            if kind == LOOKUP:
                walk = self.walks[t - stage + 1]
                count = len(walk.reads)
                walk.level(self.model, level)
                if len(walk.reads) > count:
                    reads.add((ram, 0))
                    self.stats["level_reads"] += 1
            elif kind == TOKEN and ram in payload:
                self.check(bool(self.model.commits[ram]), f"level {level} token without a queued commit")
                address = self.model.token(ram)
                self.record(ram, address, self.model.read(ram, address))
                self.stats["tokens_level"] += 1
        kind, payload = self.slot_at(RULE_STAGE)
        if kind == LOOKUP:
            walk = self.walks[t - RULE_STAGE + 1]
            count = len(walk.reads)
            walk.rules(self.model)
            if len(walk.reads) > count:
                for bank in walk.reads[-1][1][1]:
                    reads.add((RULE_RAM, bank))
                self.stats["rule_reads"] += 1
        elif kind == TOKEN and RULE_RAM in payload:
            self.check(bool(self.model.commits[RULE_RAM]), "rule token without a queued commit")
            address = self.model.token(RULE_RAM)
            self.record(RULE_RAM, address, self.model.read(RULE_RAM, address))
            self.stats["tokens_rule"] += 1
        for index in range(LEVELS + 1):
            if landed >> index & 1:
                ram = 1 + index
                self.check(bool(self.model.posted[ram]), f"RAM {ram}: posted write landed that was never accepted")
                if self.model.posted[ram]:
                    address = self.model.land(ram)
                    self.record(ram, address, self.model.read(ram, address))
                    bank = address % 16 if ram == RULE_RAM else 0
                    self.check((ram, bank) not in reads, f"RAM {ram}: posted write landed beside a read")
                    self.posted_landed[ram] += 1
                    self.stats["posted_landed"] += 1
        self.handshake(*ready)

        # answer of the slot in stage 54
        start = t - ANSWER_STAGE + 1
        walk = self.walks.pop(start, None)
        got = (status, rule)
        if walk is None:
            self.check(got == (NONE, 0), f"answer {got} without a classified key")
        else:
            want = walk.answer()
            self.check(got == want, f"slot {start} {walk.key}: got {got}, expected {want}, reads {walk.reads}")
            self.answers.append((walk.key, want))
            self.stats["full_depth"] += sum(1 for ram, _ in walk.reads if 1 <= ram <= LEVELS) == LEVELS
            self.stats[("none", "match", "no_match", "poison")[want[0]]] += 1

        # error events, each at its RAM's event stage
        for ram in range(RAMS):
            stage = ROOT_EVENT_STAGE if ram == ROOT_RAM else RULE_EVENT_STAGE if ram == RULE_RAM else \
                level_stage(ram - 1, LEVEL_EVENT_STAGE)
            kind, payload = self.slot_at(stage)
            walk = self.walks.get(t - stage + 1) if kind == LOOKUP else None
            want = walk.events.get(ram) if walk is not None else None
            valid = err_valid >> ram & 1
            info = err_info >> (INFO_BITS * ram) & INFO_MASK
            self.event(ram, want, valid, info, walk)
        self.slots.pop(t - ANSWER_STAGE - 2, None)
        await RisingEdge(dut.clk)
        self.cycle += 1

    def event(self, ram, want, valid, info, walk=None):
        if want is None:
            if valid and info >> 31 & 1:
                self.scrub_event(ram, info)
            else:
                self.check(not valid, f"RAM {ram}: unexpected event {info:#x}")
        elif self.scrub and want >> 32 == ERRK_CORRECTED and (not valid or info >> 31 & 1 or
                                                              info == event_info(ERRK_FORMAT, want & 0xFFFFF)):
            # The scrubber repaired the word before this key read it. The cycle may carry the scrubber's event on
            # another word, or the format error of the repaired word, which a corrected error had gone ahead of.
            self.stats["repaired_before_lookup"] += 1
            if valid and info >> 31 & 1:
                self.scrub_event(ram, info)
        elif self.scrub and want >> 32 == ERRK_CORRECTED and valid and self.later_word_event(ram, want, info, walk):
            # The scrubber repaired the first bank of the block with an error before this key read it, so the
            # key reports the next bank with an error.
            self.stats["repaired_before_lookup"] += 1
        else:
            self.check(valid and info == want, f"RAM {ram}: event {valid}/{info:#x}, expected {want:#x}")
            self.stats[f"event_{('ce', 'ue', 'format')[want >> 32]}"] += 1

    def word_values(self, ram, address):
        """The contents that a word has had in the last SCRUB_WINDOW cycles, the one before them and its
        contents now."""
        history = self.history.get((ram, address), [])
        values = [raw for cycle, raw in history if cycle >= self.cycle - SCRUB_WINDOW]
        values += [raw for cycle, raw in history if cycle < self.cycle - SCRUB_WINDOW][-1:]
        if address < ram_words(ram):
            values.append(self.model.read(ram, address))
        return values

    def later_word_event(self, ram, want, info, walk):
        """Whether a key's event names a bank of its rule block after the wanted one, as that word's contents
        at some time in the scrub window give it."""
        if ram != RULE_RAM or walk is None or info >> 31 & 1:
            return False
        address = info & 0xFFFFF
        blocks = [block for kind, block in walk.reads if kind == RULE_RAM]
        if not blocks or address // 16 != blocks[-1][0] or address % 16 not in blocks[-1][1]:
            return False
        if address <= (want & 0xFFFFF):
            return False
        return info in [read_event(raw, ram_codewords(ram), address) for raw in self.word_values(ram, address)]

    def scrub_event(self, ram, info):
        """An event of no key must be the scrubber's, for a word whose contents at some time in the last
        SCRUB_WINDOW cycles give it."""
        address = info & 0xFFFFF
        wanted = [read_event(raw, ram_codewords(ram), address, scrub=1) for raw in self.word_values(ram, address)]
        self.stats[f"scrub_{'ue' if info >> 32 else 'ce'}"] += 1
        self.check(self.scrub and info in wanted, f"RAM {ram}: event {info:#x} of no key")

    async def drain(self):
        """Send every outstanding token, land every posted write and let the pipeline empty."""
        saved = self.slot_policy
        self.slot_policy = lambda bench: (TOKEN, token) if (token := bench.token_due()) else IDLE_SLOT
        while self.root_port or self.word_port or self.rule_port or \
                any(self.accepted[ram] > self.tokens[ram] for ram in range(RAMS)):
            await self.step()
        while self.posted_outstanding():
            await self.step()
        await self.run(ANSWER_STAGE + 4)
        self.slot_policy = saved


# --------------------------------------------------------------------- images and keys
class Forest:
    """Random ACL trees: roots at every start level, nodes cutting on every field, shared children, leaf words
    with several descriptors, and blocks of 1 to 16 rules whose prefixes and ports come from a few hot values, so
    that keys near those values match some rules and miss others."""

    def __init__(self, bench, word_share=1.0, row_share=1.0):
        self.bench = bench
        self.rng = bench.rng
        self.words_left = [max(2, int(WORDS * word_share))] * LEVELS
        self.next_word = [0] * LEVELS
        self.rows_left = max(2, int(ROWS * row_share))
        self.next_row = 0
        self.writes = []
        self.leaves = [None] * LEVELS
        self.acls = []
        rng = self.rng
        self.hot = {0: [normalize(rng.getrandbits(32), 0) for _ in range(6)],
                    1: [rng.getrandbits(128) for _ in range(6)]}
        self.ports = [0, 22, 80, 443, 1023, 1024, 49152, 65535]
        self.number = 1

    def word(self, level):
        if self.words_left[level] == 0:
            return None
        self.words_left[level] -= 1
        word = self.next_word[level]
        self.next_word[level] += 1
        return word

    def address(self, family):
        rng = self.rng
        base = rng.choice(self.hot[family])
        width = 32 if family == 0 else 128
        flips = rng.choice((0, 0, 1, 2, 8, width))
        return normalize((base >> (128 - width)) ^ rng.getrandbits(flips), family) if family == 0 else \
            base ^ rng.getrandbits(flips)

    def rule(self, family):
        rng = self.rng
        width = 32 if family == 0 else 128

        def prefix():
            length = rng.choice((0, 0, 1, 8, 16, 24, width - 1, width, rng.randrange(width + 1)))
            # bits beyond the length are ignored, so some are left set
            return (self.address(family), length)

        def ports():
            pick = rng.random()
            if pick < 0.5:
                return (0, 0xFFFF)
            low = rng.choice(self.ports)
            high = rng.choice([port for port in self.ports if port >= low])
            return (low, high)

        proto = None if rng.random() < 0.5 else rng.choice((6, 17, 1))
        number = self.number
        self.number += rng.randrange(1, 4)
        return rule_row(number & 0xFFFF, family, prefix(), prefix(), ports(), ports(), proto)

    def block(self, family):
        count = self.rng.choice((1, 2, 3, 4, 7, 9, 15, 16, self.rng.randrange(1, 17)))
        first = self.rng.randrange(0, 17 - count)
        if self.rows_left == 0:
            return None
        self.rows_left -= 1
        row = self.next_row
        self.next_row += 1
        for bank in range(first, first + count):
            self.writes.append((RULE_RAM, row * 16 + bank, self.rule(family)))
        return descriptor(row, first, count)

    def leaf(self, level, family):
        """A reference to a new descriptor in the open leaf word of the level, opening a new word when full."""
        state = self.leaves[level]
        if state is None or len(state[1]) == 8 or state[2] != family:
            word = self.word(level)
            if word is None:
                return ref_empty()
            state = [word, [], family]
            self.leaves[level] = state
            self.writes.append(None)
            state.append(len(self.writes) - 1)
        desc = self.block(family)
        if desc is None:
            return ref_empty()
        state[1].append(desc)
        self.writes[state[3]] = (1 + level, state[0], leaf_word(state[1]))
        return ref_leaf(state[0], len(state[1]) - 1)

    def cut(self):
        rng = self.rng
        widths = {SRC: 128, DST: 128, SPORT: 16, DPORT: 16, PROTO: 8}
        field_a = rng.choice((SRC, DST, SPORT, DPORT, PROTO))
        width_a = rng.randrange(1, 5)
        offset_a = rng.choice((0, widths[field_a] - width_a, rng.randrange(widths[field_a] - width_a + 1)))
        width_b = rng.randrange(0, 5 - width_a)
        field_b = rng.choice((SRC, DST, SPORT, DPORT, PROTO))
        offset_b = rng.choice((0, widths[field_b] - width_b, rng.randrange(widths[field_b] - width_b + 1)))
        if width_b == 0:
            field_b, offset_b = rng.randrange(8), rng.randrange(128)
        return (field_a, offset_a, width_a), (field_b, offset_b, width_b)

    def subtree(self, level, family, depth):
        rng = self.rng
        if level < LEVELS - 1 and depth > 0 and rng.random() < 0.75:
            word = self.word(level)
            if word is not None:
                cut_a, cut_b = self.cut()
                children = []
                for _ in range(1 << (cut_a[2] + cut_b[2])):
                    pick = rng.random()
                    if children and pick < 0.25:
                        children.append(rng.choice(children))
                    elif pick < 0.32:
                        children.append(ref_empty())
                    else:
                        children.append(self.subtree(level + 1, family, depth - 1))
                self.writes.append((1 + level, word, node_word(cut_a, cut_b, children)))
                return ref_node(word)
        return self.leaf(level, family)

    def acl(self, family, number, start=None, depth=3, catch=None):
        start = self.rng.randrange(LEVELS) if start is None else start
        ref = self.subtree(start, family, depth)
        if catch is None and self.rng.random() < 0.5:
            catch = self.rng.getrandbits(16)
        self.writes.append((ROOT_RAM, family * 64 + number, root_entry(ref, start, catch)))
        self.acls.append((family, number))

    def key(self, family=None, number=None):
        rng = self.rng
        if family is None:
            if self.acls and rng.random() < 0.9:
                family, number = rng.choice(self.acls)
            else:
                family, number = rng.getrandbits(1), rng.getrandbits(6)
        return Key(family, number, self.address(family), self.address(family), rng.choice(self.ports + [
            rng.getrandbits(16)]), rng.choice(self.ports + [rng.getrandbits(16)]), rng.choice((6, 17, 1, 0, 255)))


async def install(bench, writes):
    """Load words, by backdoor or through the write ports (posted words and rows, root commits by token)."""
    writes = [write for write in writes if write is not None]
    if BACKDOOR:
        for ram, address, data in writes:
            bench.load(ram, address, data)
        return
    saved = bench.slot_policy
    bench.slot_policy = lambda bench: (TOKEN, token) if (token := bench.token_due()) else IDLE_SLOT
    for ram, address, data in writes:
        if ram == ROOT_RAM:
            bench.root_port.append((address, data))
        elif ram == RULE_RAM:
            bench.rule_port.append((address, data, 0))
        else:
            bench.word_port.append((ram - 1, address, data, 0))
    await bench.drain()
    bench.slot_policy = saved


def keys_policy(keys, rate=1.0):
    """Slot chooser over a list of keys, one per slot at the given rate."""
    pending = deque(keys)

    def choose(bench):
        if pending and bench.rng.random() < rate:
            return (LOOKUP, pending.popleft())
        return IDLE_SLOT

    return choose


async def run_keys(bench, keys, rate=1.0):
    bench.slot_policy = keys_policy(keys, rate)
    goal = len(bench.answers) + len(keys)
    while len(bench.answers) < goal:
        await bench.step()
    bench.slot_policy = None


def traffic(forest, lookup_rate=0.9, token_rate=0.5):
    def choose(bench):
        rng = bench.rng
        if rng.random() < token_rate:
            token = bench.token_due()
            if token:
                return (TOKEN, token)
        if rng.random() < lookup_rate:
            return (LOOKUP, forest.key())
        return IDLE_SLOT

    return choose


async def start(dut, seed, garbage=True):
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    bench = Bench(dut, seed * 7919 + cocotb.RANDOM_SEED)
    await bench.reset(garbage=garbage)
    return bench


def ipv4(text):
    return normalize(int.from_bytes(bytes(int(part) for part in text.split(".")), "big"), 0)


# --------------------------------------------------------------------- tests
@cocotb.test()
async def sweep_and_empty_lookups(dut):
    """After the sweep every RAM holds zero codewords, so every root entry is empty without a catch-all: keys of
    every ACL and family answer no match from the first cycle after the sweep, and slots without a key answer
    nothing."""
    bench = await start(dut, 11)
    bench.compare_images()
    forest = Forest(bench)
    bench.slot_policy = lambda bench: (LOOKUP, forest.key(bench.rng.getrandbits(1), bench.rng.getrandbits(6))) \
        if bench.rng.random() < 0.8 else IDLE_SLOT
    await bench.run(400)
    await bench.drain()
    stats = bench.stats
    assert stats["no_match"] > 250 and stats["no_match"] == len(bench.answers), stats
    bench.finish()


@cocotb.test()
async def worked_example(dut):
    """The specification's worked example: the node at level 2 cuts on destination port bits 13 to 15 and source
    bit 31, the key 198.51.100.7 to 192.0.2.10, tcp 49152 to 22 takes child 13, slot 5 of leaf word 0x0A5 at level
    3, and the block of row 0x031, banks 2 to 4, answers rule 5. Keys that take the node's other children reach
    the other leaves, the empty child (catch-all) and node word 0x3FF, past the simulation geometry."""
    assert WORDS > 0x0A5 and ROWS > 0x031, "the worked example needs 166 words and 50 rows"
    bench = await start(dut, 13)
    node = 0x58D60F90_10484121_04841210_4C413104_C4138292_4A4A292C_A400034A_5E2947FF
    leaf = 0x9C100802_20404518_10004300_1062430C_55200000_00000000_00000000_00000000
    rows = [0x430310000030000F_FFF0000FFFF00000_CB00710000000000_0000000000000000_C000020000000000_0000000000000000,
            0x430000600050000F_FFF0016001600000_C633640000000000_0000000000000000_0000000000000000_0000000000000000,
            0x400000600090000F_FFF0016001600000_0000000000000000_0000000000000000_0000000000000000_0000000000000000]
    assert node == node_word((DPORT, 13, 3), (SRC, 31, 1), [node >> (210 - 14 * i) & 0x3FFF for i in range(16)])
    assert rows[1] == rule_row(5, 0, (ipv4("198.51.100.0"), 24), (0, 0), (0, 0xFFFF), (22, 22), 6)
    writes = [(ROOT_RAM, 3, root_entry(ref_node(0x021), 2, catch=0x7777)), (3, 0x021, node), (4, 0x0A5, leaf)]
    writes += [(RULE_RAM, 0x031 * 16 + 2 + index, row) for index, row in enumerate(rows)]
    # the other leaf word and blocks of the example's descriptors, one wildcard rule each
    others = [descriptor(0x040 + slot, slot, 1) for slot in range(4)]
    writes.append((4, 0x0A4, leaf_word(others)))
    writes += [(RULE_RAM, (0x040 + slot) * 16 + slot, rule_row(0x100 + slot)) for slot in range(4)]
    for slot, desc in enumerate((0x02010, 0x02204, 0x0228C, 0x04001, 0x06002, 0x06243, 0x062A9)):
        row, bank, count = desc >> 9, desc >> 5 & 0xF, desc & 0x1F
        if slot != 5:
            writes += [(RULE_RAM, row * 16 + b, rule_row(0x200 + 16 * slot + b)) for b in range(bank, bank + count)]
    await install(bench, writes)
    key = Key(0, 3, ipv4("198.51.100.7"), ipv4("192.0.2.10"), 49152, 22, 6)
    walk = bench.model.walk(key)
    walk.root(bench.model)
    for level in range(LEVELS):
        walk.level(bench.model, level)
    walk.rules(bench.model)
    assert walk.answer() == (MATCH, 5), f"model answers {walk.answer()} for the worked example"
    keys = [key]
    rng = bench.rng
    for port in range(8):
        for source_bit in range(2):
            keys.append(Key(0, 3, ipv4("198.51.100.6") | source_bit << 96, ipv4("192.0.2.10"),
                            rng.getrandbits(16), port | rng.getrandbits(13) << 3, rng.choice((6, 17))))
    keys += [Key(0, 3, ipv4("198.51.100.7"), rng.getrandbits(32) << 96, rng.getrandbits(16), 22,
                 rng.choice((6, 17))) for _ in range(20)]
    await run_keys(bench, keys, rate=0.7)
    await bench.drain()
    assert bench.answers[0] == (key, (MATCH, 5))
    stats = bench.stats
    assert stats["match"] >= 20 and stats["poison"] >= 1, stats
    bench.finish()


@cocotb.test()
async def cut_extraction(dut):
    """Nodes at level 0 that cut on every field, with slices at offset 0, at the field's end and in between, one
    and two cuts (on two fields or twice on one), and the cut B fields ignored when its width is 0. Every child is
    its own leaf slot and one-rule block, so the rule number tells the child that the key took."""
    bench = await start(dut, 19)
    rng = bench.rng
    forest = Forest(bench)
    writes = []
    # children 0 to 15 of each family: leaf words 0 to 3 at level 1, blocks of one wildcard rule
    for family in (0, 1):
        for half in (0, 1):
            descs = []
            for child in range(8 * half, 8 * half + 8):
                row = 16 * family + child
                descs.append(descriptor(row, child, 1))
                writes.append((RULE_RAM, row * 16 + child, rule_row(0x1000 + 0x100 * family + child, family)))
            writes.append((2, 2 * family + half, leaf_word(descs)))
    children = {family: [ref_leaf(2 * family + child // 8, child % 8) for child in range(16)] for family in (0, 1)}
    roots = min(ROOT_ENTRIES, WORDS - 1)
    for rounds in range(3):
        cuts = {}
        for index in range(roots):
            family = index // 64
            cut_a, cut_b = forest.cut()
            if rng.random() < 0.2 and cut_a[2] < 4:
                # both cuts on one field
                width = rng.randrange(1, 5 - cut_a[2])
                field_width = {SRC: 128, DST: 128, SPORT: 16, DPORT: 16, PROTO: 8}[cut_a[0]]
                cut_b = (cut_a[0], rng.randrange(field_width - width + 1), width)
            cuts[index] = (cut_a, cut_b)
            writes.append((1, 1 + index, node_word(cut_a, cut_b, children[family])))
            writes.append((ROOT_RAM, index, root_entry(ref_node(1 + index), 0)))
        await install(bench, writes)
        writes = []
        keys = []
        for index in range(roots):
            family, number = index // 64, index % 64
            for _ in range(6):
                key = forest.key(family, number)
                if rng.random() < 0.5:
                    key.src = normalize(rng.getrandbits(128), family)
                    key.dst = normalize(rng.getrandbits(128), family)
                    key.sport, key.dport, key.proto = rng.getrandbits(16), rng.getrandbits(16), rng.getrandbits(8)
                keys.append(key)
        rng.shuffle(keys)
        bench.answers.clear()
        await run_keys(bench, keys)
        await bench.drain()
        seen = {rule & 0xFF for key, (status, rule) in bench.answers if status == MATCH}
        assert len(seen) == 16, f"children taken: {sorted(seen)}"
        assert all(status == MATCH for _, (status, _) in bench.answers), "a cut key did not match its child"
    bench.finish()


def edge_keys(rng, family, rule):
    """A key that the rule's fields all take, then keys that step over one edge of one field."""
    width = 32 if family == 0 else 128
    slen, dlen = rule["src"][1], rule["dst"][1]

    def flip(address, position):
        return address ^ (1 << (127 - position)) if position < width else address

    base = Key(family, 0, rule["src"][0], rule["dst"][0], rule["sport"][0], rule["dport"][0],
               rule["proto"] if rule["proto"] is not None else rng.getrandbits(8))
    keys = [base]
    for name, length in (("src", slen), ("dst", dlen)):
        for position in (length - 1, length, 0, width - 1):
            if 0 <= position < width:
                key = Key(**vars(base))
                setattr(key, name, flip(getattr(base, name), position))
                keys.append(key)
    for name in ("sport", "dport"):
        low, high = rule[name]
        for port in (low - 1, low, low + 1, high - 1, high, high + 1, 0, 0xFFFF):
            if 0 <= port <= 0xFFFF:
                key = Key(**vars(base))
                setattr(key, name, port)
                keys.append(key)
    if rule["proto"] is not None:
        for proto in (rule["proto"] ^ 1, rule["proto"] ^ 0x80):
            key = Key(**vars(base))
            key.proto = proto
            keys.append(key)
    return keys


@cocotb.test()
async def rule_field_edges(dut):
    """One-rule blocks, one per ACL, with prefix lengths 0, 1, the family's width, past it, and in between, port
    ranges of one port, the whole range, an empty range and ordinary ones, exact and any protocol. Keys step over
    every edge: the last bit inside each prefix and the first bit past it, each port bound and its neighbours,
    and a protocol one bit off."""
    bench = await start(dut, 29)
    rng = bench.rng
    for rounds in range(4):
        writes = []
        keys = []
        for family in (0, 1):
            width = 32 if family == 0 else 128
            lengths = [0, 1, width - 1, width, rng.randrange(width + 1), rng.randrange(width + 1), 200, 129]
            descs = []
            for number in range(16):
                row = 16 * family + number
                bank = rng.randrange(16)

                def prefix():
                    length = rng.choice(lengths)
                    value = normalize(rng.getrandbits(128), family)
                    if rng.random() < 0.3:
                        # bits past the length set, which the compare must ignore
                        value |= rng.getrandbits(128) & ((1 << (128 - min(length, 128))) - 1)
                    return (value, length)

                def ports():
                    pick = rng.random()
                    if pick < 0.2:
                        return (0, 0xFFFF)
                    if pick < 0.35:
                        port = rng.choice((0, 22, 0xFFFF))
                        return (port, port)
                    if pick < 0.45:
                        return (40000, 30000)
                    low = rng.getrandbits(16)
                    return (low, rng.randrange(low, 0x10000))

                rule = {"src": prefix(), "dst": prefix(), "sport": ports(), "dport": ports(),
                        "proto": None if rng.random() < 0.3 else rng.getrandbits(8)}
                writes.append((RULE_RAM, row * 16 + bank,
                               rule_row(0x2000 + 32 * family + number, family, rule["src"], rule["dst"],
                                        rule["sport"], rule["dport"], rule["proto"])))
                descs.append(descriptor(row, bank, 1))
                for key in edge_keys(rng, family, rule):
                    key.number = number
                    keys.append(key)
            for word in (0, 1):
                writes.append((5, 2 * family + word, leaf_word(descs[8 * word:8 * word + 8])))
            for number in range(16):
                writes.append((ROOT_RAM, 64 * family + number,
                               root_entry(ref_leaf(2 * family + number // 8, number % 8), 4)))
        await install(bench, writes)
        rng.shuffle(keys)
        await run_keys(bench, keys, rate=0.9)
        await bench.drain()
    stats = bench.stats
    assert stats["match"] > 200 and stats["no_match"] > 400, stats
    bench.finish()


@cocotb.test()
async def bank_order_blocks(dut):
    """Blocks of every size from 1 to 16 rules at every first bank, with some of their rules matching the key and
    others not: the answer is the lowest matching bank of the block, never a bank outside it, and a block with no
    match falls back to the catch-all or answers no match."""
    bench = await start(dut, 31)
    rng = bench.rng
    cases = [(count, first) for count in range(1, 17) for first in range(0, 17 - count)]
    rng.shuffle(cases)
    while cases:
        writes = []
        keys = []
        for number in range(min(64, ROWS, len(cases))):
            count, first = cases.pop()
            family = rng.getrandbits(1)
            row = number
            key = Key(family, number, normalize(rng.getrandbits(128), family), normalize(rng.getrandbits(128), family),
                      rng.getrandbits(16), rng.getrandbits(16), rng.choice((6, 17)))
            for bank in range(16):
                matching = rng.random() < 0.3
                dport = (key.dport, key.dport) if matching else ((key.dport + 1) & 0xFFFF, (key.dport + 1) & 0xFFFF)
                writes.append((RULE_RAM, row * 16 + bank,
                               rule_row(0x4000 + 16 * number + bank, family, (key.src, rng.randrange(40)),
                                        (0, 0), (0, 0xFFFF), dport, None)))
            writes.append((6, number, leaf_word([descriptor(row, first, count)])))
            catch = rng.getrandbits(16) if rng.random() < 0.5 else None
            writes.append((ROOT_RAM, 64 * family + number, root_entry(ref_leaf(number, 0), 5, catch)))
            keys += [key, Key(**vars(key))]
        await install(bench, writes)
        await run_keys(bench, keys)
        await bench.drain()
    stats = bench.stats
    assert stats["match"] > 150 and stats["poison"] == 0, stats
    bench.finish()


@cocotb.test()
async def catch_all_and_empty(dut):
    """Empty root references and empty children, with and without a catch-all, catch-all numbers 0 and 0xFFFF,
    blocks that miss, and reserved root entry bits, which lookups ignore."""
    bench = await start(dut, 37)
    rng = bench.rng
    writes = []
    keys = []
    for number in range(64):
        family = number & 1
        catch = (None, 0, 0xFFFF, rng.getrandbits(16))[number % 4]
        entry_kind = number // 4 % 4
        if entry_kind == 0:
            entry = root_entry(ref_empty(), rng.randrange(8), catch)
        elif entry_kind == 1:
            # a node whose children are all empty
            writes.append((1, number, node_word((SPORT, 0, 4), (0, 0, 0), [ref_empty()] * 16)))
            entry = root_entry(ref_node(number), 0, catch)
        elif entry_kind == 2:
            # a block that never matches (destination port range empty)
            writes.append((3, number, leaf_word([descriptor(number % ROWS, 0, 16)])))
            for bank in range(16):
                writes.append((RULE_RAM, (number % ROWS) * 16 + bank, rule_row(bank + 1, family,
                                                                               dport=(2, 1))))
            entry = root_entry(ref_leaf(number, 0), 2, catch)
        else:
            entry = root_entry(ref_empty(), 0, catch) | rng.getrandbits(30) << 34
        writes.append((ROOT_RAM, 64 * family + number, entry))
        keys += [random_key(rng, family, number) for _ in range(3)]
    await install(bench, writes)
    rng.shuffle(keys)
    await run_keys(bench, keys)
    await bench.drain()
    stats = bench.stats
    assert stats["match"] > 100 and stats["no_match"] > 30 and stats["poison"] == 0, stats
    bench.finish()


def random_key(rng, family, number):
    return Key(family, number, normalize(rng.getrandbits(128), family), normalize(rng.getrandbits(128), family),
               rng.getrandbits(16), rng.getrandbits(16), rng.getrandbits(8))


@cocotb.test()
async def full_depth_walks(dut):
    """Roots at every start level s with 7 - s node levels below them, so the walk from level 0 reads every level
    and finds its leaf word at level 7, a leaf root at level 7, and a node word read at level 7, which is a format
    error. Every key reads each level at most once and carries its descriptor to the rule read."""
    bench = await start(dut, 43)
    rng = bench.rng
    forest = Forest(bench)
    writes = []
    for start_level in range(LEVELS):
        for family in (0, 1):
            number = 8 * family + start_level
            word = 16 + number
            # leaf word at level 7 and its block
            row = number
            writes.append((RULE_RAM, row * 16 + 3, rule_row(0x5000 + number, family, sport=(0, 0x7FFF))))
            writes.append((RULE_RAM, row * 16 + 4, rule_row(0x5100 + number, family)))
            writes.append((8, word, leaf_word([descriptor(row, 3, 2)] * 3)))
            ref = ref_leaf(word, rng.randrange(3))
            for level in range(LEVELS - 2, start_level - 1, -1):
                cut_a, cut_b = forest.cut()
                children = [ref] * 16
                if level == start_level and rng.random() < 0.5:
                    children[rng.randrange(16)] = ref_empty()
                writes.append((1 + level, word, node_word(cut_a, cut_b, children)))
                ref = ref_node(word)
            writes.append((ROOT_RAM, 64 * family + number, root_entry(ref, start_level, 0x5FFF)))
        # a node at level 7
        writes.append((8, 40 + start_level, node_word((DST, 0, 2), (0, 0, 0), [ref_empty()] * 16)))
    writes.append((ROOT_RAM, 30, root_entry(ref_node(40), 7, 0x1111)))
    await install(bench, writes)
    keys = []
    for _ in range(12):
        for start_level in range(LEVELS):
            for family in (0, 1):
                key = forest.key(family, 8 * family + start_level)
                keys.append(key)
        keys.append(forest.key(0, 30))
    rng.shuffle(keys)
    await run_keys(bench, keys)
    await bench.drain()
    stats = bench.stats
    assert stats["match"] > 150 and stats["poison"] >= 12 and stats["level_reads"] > 500, stats
    assert stats["full_depth"] >= 12, stats
    bench.finish()


@cocotb.test()
async def format_checks(dut):
    """Every format check of the walk, each in an ACL of its own: reserved reference kinds at the root and in a
    node, words past the geometry, word types 0 and 3 and the wrong type for the reference, a node at level 7,
    each cut check, leaf counts and slots, each descriptor check, and rule rows of the wrong type or family. Each
    poisons the key and is logged as a format error under the RAM that holds the faulty field."""
    bench = await start(dut, 47)
    rng = bench.rng
    good_leaf = leaf_word([descriptor(1, 0, 2)] * 4)
    writes = [(RULE_RAM, 16, rule_row(0x600, 0)), (RULE_RAM, 17, rule_row(0x601, 0)), (4, 1, good_leaf),
              (RULE_RAM, 2 * 16, rule_row(0x700, 1)), (RULE_RAM, 2 * 16 + 1, rule_row(0x701, 1)),
              (4, 2, leaf_word([descriptor(2, 0, 2)]))]
    faults = []

    def node_at(level, word, cut_a, cut_b=(0, 0, 0), child=None):
        writes.append((1 + level, word, node_word(cut_a, cut_b, [child if child is not None else
                                                               ref_leaf(1, 0)] * 16)))

    # root references
    for kind in range(2, 8):
        faults.append(root_entry((kind << 10) | 1, 3, 0x111))
    if WORDS < 1024:
        faults.append(root_entry(ref_node(WORDS), 3))
        faults.append(root_entry(ref_leaf(1023, 0), 3))
        node_at(2, 3, (SRC, 0, 1), child=ref_node(WORDS + rng.randrange(1024 - WORDS)))
        faults.append(root_entry(ref_node(3), 2))
    # word types
    faults.append(root_entry(ref_node(7), 3))
    writes.append((4, 8, (3 << 254) | rng.getrandbits(200)))
    faults.append(root_entry(ref_node(8), 3))
    faults.append(root_entry(ref_node(1), 3))
    node_at(3, 9, (DPORT, 0, 2))
    faults.append(root_entry(ref_leaf(9, 0), 3))
    node_at(7, 10, (DPORT, 0, 2), child=ref_empty())
    faults.append(root_entry(ref_node(10), 7))
    # cuts
    for index, (cut_a, cut_b) in enumerate((((5, 0, 1), (0, 0, 0)), ((7, 0, 2), (0, 0, 0)), ((SRC, 0, 0), (0, 0, 0)),
                                            ((SRC, 0, 3), (DST, 0, 2)), ((SRC, 0, 4), (DST, 0, 1)),
                                            ((SRC, 126, 3), (0, 0, 0)), ((SPORT, 13, 4), (0, 0, 0)),
                                            ((PROTO, 5, 4), (0, 0, 0)), ((PROTO, 0, 1), (5, 0, 1)),
                                            ((DST, 0, 1), (DPORT, 14, 3)), ((DST, 0, 1), (PROTO, 6, 3)),
                                            ((DST, 0, 1), (SRC, 127, 2)))):
        node_at(3, 11 + index, cut_a, cut_b)
        faults.append(root_entry(ref_node(11 + index), 3))
    # children of a node
    for index, kind in enumerate(range(2, 8)):
        node_at(3, 30 + index, (PROTO, 7, 1), child=(kind << 10) | 1)
        faults.append(root_entry(ref_node(30 + index), 3))
    # leaf counts and slots
    for index, (count, slot) in enumerate(((0, 0), (9, 0), (15, 2), (3, 3), (3, 7), (8, 7))):
        descs = [descriptor(1, 0, 2)] * 8
        writes.append((4, 40 + index, leaf_word(descs, count=count)))
        faults.append(root_entry(ref_leaf(40 + index, slot), 3))
    # descriptors
    for index, desc in enumerate((descriptor(1, 0, 0), descriptor(1, 0, 17), descriptor(1, 0, 31),
                                  descriptor(1, 15, 2), descriptor(1, 9, 8), descriptor(ROWS % 1024, 0, 1))):
        if index == 5 and ROWS >= 1024:
            continue
        writes.append((4, 50 + index, leaf_word([desc])))
        faults.append(root_entry(ref_leaf(50 + index, 0), 3))
    # rule rows of the block
    for index, row in enumerate((rule_row(1, 0, row_type=0), rule_row(2, 0, row_type=2), rule_row(3, 0, row_type=3),
                                 rule_row(4, 1))):
        bank = rng.randrange(1, 16)
        writes.append((RULE_RAM, (3 + index) * 16 + 0, rule_row(0x900, 0)))
        writes.append((RULE_RAM, (3 + index) * 16 + bank, row))
        writes.append((4, 60 + index, leaf_word([descriptor(3 + index, 0, bank + 1)])))
        faults.append(root_entry(ref_leaf(60 + index, 0), 3))
    # a good walk of each family beside them
    faults.append(root_entry(ref_leaf(1, 2), 3))
    assert len(faults) <= 63
    for number, entry in enumerate(faults):
        writes.append((ROOT_RAM, number, entry))
    writes.append((ROOT_RAM, 64 + 63, root_entry(ref_leaf(2, 0), 3)))
    writes.append((ROOT_RAM, 63, root_entry(ref_leaf(2, 0), 3)))
    await install(bench, writes)
    keys = [random_key(rng, 0, number) for number in range(len(faults)) for _ in range(3)]
    keys += [random_key(rng, 1, 63) for _ in range(3)] + [random_key(rng, 0, 63) for _ in range(3)]
    rng.shuffle(keys)
    await run_keys(bench, keys)
    await bench.drain()
    stats = bench.stats
    assert stats["poison"] == 3 * (len(faults) - 1) and stats["match"] == 9, stats
    assert stats["event_format"] == stats["poison"], stats
    bench.finish()


def damage(bench, ram, address, bits):
    """Flip bits of chosen codewords of a stored word: bits is a list of (codeword, bit in the codeword)."""
    bench.flip(ram, address, [72 * codeword + bit for codeword, bit in bits])


@cocotb.test()
async def ecc_errors(dut):
    """Single and double bit errors planted in root entries, node words, leaf words and rule rows, in data and
    check bits and in every codeword: a corrected word gives the right answer and a corrected event, an
    uncorrectable one poisons the key, and in a block the memory error of the lowest damaged bank is logged ahead
    of any format error. The catch-all never answers for a poisoned key."""
    bench = await start(dut, 53)
    rng = bench.rng
    forest = Forest(bench, word_share=0.5, row_share=0.5)
    for family in (0, 1):
        for number in range(16):
            forest.acl(family, number, depth=rng.choice((0, 1, 2)))
    await install(bench, forest.writes)
    reads = Counter()
    bench.slot_policy = lambda bench: (LOOKUP, forest.key())
    await bench.run(200)
    for _ in range(60):
        # damage a word that keys read, then let keys run over it
        walk = bench.model.walk(forest.key())
        walk.root(bench.model)
        for level in range(LEVELS):
            walk.level(bench.model, level)
        walk.rules(bench.model)
        ram, address = rng.choice(walk.reads)
        double = rng.random() < 0.4
        if ram == RULE_RAM:
            row, banks = address
            chosen = rng.sample(banks, min(len(banks), rng.choice((1, 1, 2))))
            for bank in chosen:
                codeword = rng.randrange(6)
                bits = rng.sample(range(72), 2 if double else 1)
                damage(bench, RULE_RAM, row * 16 + bank, [(codeword, bit) for bit in bits])
        else:
            codewords = ram_codewords(ram)
            codeword = rng.randrange(codewords)
            bits = rng.sample(range(72), 2 if double else 1)
            damage(bench, ram, address, [(codeword, bit) for bit in bits])
            if rng.random() < 0.2 and codewords > 1:
                damage(bench, ram, address, [((codeword + 1) % codewords, rng.randrange(72))])
        reads[ram] += 1
        await bench.run(rng.randrange(10, 40))
        if rng.random() < 0.15:
            # repair every damaged word, as software would by rewriting it
            await bench.drain()
            for ram in range(RAMS):
                for address in range(ram_words(ram)):
                    raw = bench.model.read(ram, address)
                    if read_event(raw, ram_codewords(ram), address) is not None:
                        bench.load(ram, address, raw=corrected(raw, ram_codewords(ram)))
    await bench.drain()
    stats = bench.stats
    dut._log.info("damaged reads by RAM %s", dict(reads))
    assert stats["event_ce"] > 40 and stats["event_ue"] > 20 and stats["poison"] > 100, stats
    bench.finish()


class Updates:
    """Software's side of the write ports: new subtrees and blocks written as posted words and rows, then linked
    in by a root commit or an in-place commit of a node or leaf word; committed rule rows that repair a row with
    its own fields; and posted words and rows to free space. The model follows every landing and token, so the
    answers check the versions that each key read."""

    def __init__(self, bench, forest):
        self.bench = bench
        self.forest = forest
        self.linking = None

    def tick(self, rate):
        bench = self.bench
        forest = self.forest
        rng = bench.rng
        if self.linking is not None:
            # a commit joins only once every posted write before it has landed
            if bench.posted_outstanding() == 0:
                ram, address, data = self.linking
                if ram == ROOT_RAM:
                    bench.root_port.append((address, data))
                else:
                    bench.word_port.append((ram - 1, address, data, 1))
                self.linking = None
            return
        if rng.random() >= rate or len(bench.word_port) + len(bench.rule_port) > 12:
            return
        pick = rng.random()
        if pick < 0.45:
            # a new tree for an ACL, posted, then its root entry committed
            family, number = rng.choice(forest.acls) if forest.acls and rng.random() < 0.8 else \
                (rng.getrandbits(1), rng.getrandbits(6))
            before = len(forest.writes)
            forest.acl(family, number, depth=rng.choice((0, 1, 2)))
            new = [write for write in forest.writes[before:] if write is not None]
            root = [write for write in new if write[0] == ROOT_RAM][0]
            for ram, address, data in new:
                if ram == RULE_RAM:
                    bench.rule_port.append((address, data, 0))
                elif ram != ROOT_RAM:
                    bench.word_port.append((ram - 1, address, data, 0))
            self.linking = root
        elif pick < 0.7:
            # an in-place commit of a node or leaf word that keys reach, with its contents changed
            level = rng.randrange(LEVELS)
            if forest.next_word[level] == 0:
                return
            word = rng.randrange(forest.next_word[level])
            raw = bench.model.levels[level][word]
            data = 0
            for index in range(4):
                data |= (raw >> (72 * index) & ((1 << 64) - 1)) << (64 * index)
            if data >> 254 == 1:
                cut_a, cut_b = forest.cut()
                refs = [data >> (210 - 14 * i) & 0x3FFF for i in range(16)]
                rng.shuffle(refs)
                bench.word_port.append((level, word, node_word(cut_a, cut_b, refs), 1))
            else:
                bench.word_port.append((level, word, data ^ (rng.getrandbits(3) << 232), 1))
        elif pick < 0.85:
            # a committed rule row repairing a row with its own fields
            address = rng.randrange(16 * max(1, forest.next_row))
            raw = bench.model.rules[address % 16][address // 16]
            data = 0
            for index in range(6):
                data |= (raw >> (72 * index) & ((1 << 64) - 1)) << (64 * index)
            bench.rule_port.append((address, data, 1))
        else:
            # posted words and rows that no key reaches yet
            for _ in range(rng.randrange(1, 5)):
                level = rng.randrange(LEVELS)
                word = forest.word(level)
                if word is not None:
                    bench.word_port.append((level, word, rng.getrandbits(256), 0))
                if forest.rows_left:
                    forest.rows_left -= 1
                    row = forest.next_row
                    forest.next_row += 1
                    bench.rule_port.append((row * 16 + rng.randrange(16), rule_row(rng.getrandbits(16)), 0))


def update_traffic(forest, updates, rate, lookup_rate=0.9, token_rate=0.5):
    def choose(bench):
        updates.tick(rate)
        rng = bench.rng
        if rng.random() < token_rate:
            token = bench.token_due()
            if token:
                return (TOKEN, token)
        if rng.random() < lookup_rate:
            return (LOOKUP, forest.key())
        return IDLE_SLOT

    return choose


@cocotb.test()
async def updates_against_lookups(dut):
    """Posted subtrees and blocks linked in by root commits, in-place commits of node and leaf words, committed
    rule rows and posted writes into free space, with keys in most cycles, so that commits and posted writes land
    between a key's reads at different levels. Each key's answer is checked against the version of every RAM in
    the cycle that it read it."""
    bench = await start(dut, 59)
    forest = Forest(bench, word_share=0.35, row_share=0.35)
    for family in (0, 1):
        for number in range(8):
            forest.acl(family, number, depth=2)
    await install(bench, forest.writes)
    forest.word_share = 1.0
    forest.words_left = [WORDS - used for used in forest.next_word]
    forest.rows_left = ROWS - forest.next_row
    updates = Updates(bench, forest)
    bench.slot_policy = update_traffic(forest, updates, 0.3)
    stats = bench.stats
    for rounds in range(8):
        await bench.run(1000)
        if rounds >= 2 and stats["tokens_root"] > 20 and stats["tokens_level"] > 20 and stats["tokens_rule"] > 10:
            break
    bench.slot_policy = update_traffic(forest, updates, 0.0)
    while updates.linking is not None:
        await bench.step()
    await bench.drain()
    stats = bench.stats
    assert stats["tokens_root"] > 20 and stats["tokens_level"] > 20 and stats["tokens_rule"] > 10, stats
    assert stats["posted_landed"] > 300 and stats["match"] > 500, stats
    bench.compare_images()
    bench.finish()


@cocotb.test()
async def full_queues(dut):
    """Commit queues of 4 in every ACL RAM: with no token, a fifth commit to the root table, a level and the rule
    RAM waits at its port until a token takes one. A posted queue of 8 fills while keys read its level in every
    cycle, so its words land only in the gaps."""
    bench = await start(dut, 61)
    rng = bench.rng
    forest = Forest(bench, word_share=0.3, row_share=0.3)
    for number in range(8):
        forest.acl(0, number, start=0, depth=0)
    await install(bench, forest.writes)
    for _ in range(COMMIT_QUEUE + 2):
        bench.root_port.append((64 + rng.randrange(64), root_entry(ref_empty(), 0, rng.getrandbits(16))))
        bench.word_port.append((3, WORDS - 1, rng.getrandbits(256), 1))
        bench.rule_port.append(((ROWS - 1) * 16 + rng.randrange(16), rule_row(rng.getrandbits(16)), 1))
    bench.slot_policy = lambda bench: (LOOKUP, forest.key(0, bench.rng.randrange(8)))
    await bench.run(30)
    # the word port holds the level's fifth commit, with the root and rule commits behind their own queues
    assert len(bench.root_port) == 2 and len(bench.rule_port) == 2, "a commit port took more than its queue"
    assert len(bench.word_port) == 2, "the word port took more than the level's queue"
    await bench.drain()
    # every key reads level 0, so once they reach it, posted words to it wait for the gaps
    await bench.run(LEVEL0_STAGE + 2)
    for word in range(POSTED_QUEUE + 4):
        bench.word_port.append((0, WORDS - 1 - word, rng.getrandbits(256), 0))
    await bench.run(40)
    assert len(bench.word_port) == 4, f"{len(bench.word_port)} posted words left at the port, {bench.stats}"
    bench.slot_policy = lambda bench: (LOOKUP, forest.key(0, bench.rng.randrange(8))) \
        if bench.rng.random() < 0.7 else IDLE_SLOT
    await bench.run(80)
    await bench.drain()
    assert bench.stats["posted_landed"] >= POSTED_QUEUE + 4, bench.stats
    bench.compare_images()
    bench.finish()


def scrubbers(dut):
    return [dut.u_root] + [dut.g_level[level].u_level.u_table for level in range(LEVELS)] + [dut.u_rules.u_table]


async def count_passes(bench, goal, limit):
    passes = [0] * RAMS
    for _ in range(limit):
        await bench.step()
        value = int(bench.dut.acl_scrub_pass.value)
        for ram in range(RAMS):
            passes[ram] += value >> ram & 1
        if min(passes) >= goal:
            return passes
    raise AssertionError(f"scrub passes {passes} after {limit} cycles")


@cocotb.test()
async def scrubbing(dut):
    """Every ACL scrubber reads its RAM in free cycles, reports with the scrub flag, writes corrected words back
    and leaves uncorrectable ones alone, while keys and updates run; a write-back is dropped when a commit or a
    posted write wrote the word after the scrub read; and a scrub event that meets a key's event waits for it."""
    bench = await start(dut, 67)
    bench.scrub = True
    rng = bench.rng
    forest = Forest(bench, word_share=0.4, row_share=0.4)
    for family in (0, 1):
        for number in range(12):
            forest.acl(family, number, depth=rng.choice((0, 1, 2)))
    await install(bench, forest.writes)
    forest.words_left = [WORDS - used for used in forest.next_word]
    forest.rows_left = ROWS - forest.next_row
    updates = Updates(bench, forest)
    bench.slot_policy = update_traffic(forest, updates, 0.1, lookup_rate=0.7)
    dut.acl_scrub_interval.value = 1
    for _ in range(200):
        ram = rng.randrange(RAMS)
        address = rng.randrange(ram_words(ram))
        if read_event(bench.model.read(ram, address), ram_codewords(ram), address) is None:
            codeword = rng.randrange(ram_codewords(ram))
            bits = rng.sample(range(72), 1 if rng.random() < 0.8 else 2)
            bench.backdoor.append(lambda ram=ram, address=address, bits=bits, codeword=codeword:
                                  damage(bench, ram, address, [(codeword, bit) for bit in bits]))
        await bench.run(rng.randrange(2, 12))

    # races: damaged words just ahead of the scrubbers, rewritten by commits and posted writes
    tables = scrubbers(dut)
    stale = Counter()
    for _ in range(3000):
        if not bench.word_port and not bench.rule_port and not bench.root_port and updates.linking is None:
            ram = rng.randrange(RAMS)
            scan = int(tables[ram].u_scrub.scrub_scan_q.value)
            address = (scan + rng.randrange(3)) % ram_words(ram)
            raw = bench.model.read(ram, address)
            if read_event(raw, ram_codewords(ram), address) is None:
                bench.flip(ram, address, [rng.randrange(72 * ram_codewords(ram))])
            data = rng.getrandbits(64 * ram_codewords(ram))
            commit = rng.random() < 0.5
            if ram == ROOT_RAM:
                bench.root_port.append((address, data & ((1 << 34) - 1)))
            elif ram == RULE_RAM:
                bench.rule_port.append((address, data, int(commit)))
            else:
                bench.word_port.append((ram - 1, address, data, int(commit)))
        await bench.step()
        for ram, table in enumerate(tables):
            walker = table.u_scrub
            if int(walker.scrub_hit_now.value) and (int(walker.scrub_inflight_q.value) or int(walker.scrub_wb_q.value)):
                stale[ram] += 1
        if len(stale) == RAMS and min(stale.values()) >= 3:
            break
    await bench.drain()

    # A root scrub read beside keys whose root references are reserved: their format events go first and the
    # scrubber's waits.
    for number in range(32, 40):
        bench.load(ROOT_RAM, number, root_entry((2 << 10) | 1, 0))
    held = 0
    bench.slot_policy = lambda bench: (LOOKUP, random_key(bench.rng, 0, bench.rng.randrange(32, 40))) \
        if bench.rng.random() < 0.8 else IDLE_SLOT
    for _ in range(60):
        index = (int(tables[0].u_scrub.scrub_scan_q.value) + rng.randrange(2, 6)) % ROOT_ENTRIES
        if read_event(bench.model.root[index], 1, index) is None and not 32 <= index < 40:
            bench.flip(ROOT_RAM, index, [rng.randrange(72)])
        for _ in range(8):
            await bench.step()
            held += int(tables[0].table_scrub_held_q.value)
    assert held >= 3, f"a scrub event waited behind a key's event in only {held} cycles"

    bench.slot_policy = update_traffic(forest, updates, 0.0, lookup_rate=0.6)
    await count_passes(bench, 2, 40 * 16 * ROWS)
    dut.acl_scrub_interval.value = 0
    await bench.drain()
    bench.compare_images(scrubbed=True)
    stats = bench.stats
    dut._log.info("scrub stats %s, stale write-backs %s, held %d", dict(stats), dict(stale), held)
    assert stats["scrub_ce"] > 100 and stats["scrub_ue"] > 10, stats
    assert len(stale) == RAMS, f"stale write-backs by RAM {dict(stale)}"
    bench.finish()


@cocotb.test()
async def scrub_aged_under_updates(dut):
    """Keys in every slot but the forced bubbles, every key reading the root table, level 0 and all sixteen banks,
    with posted words, posted rows and commits to those RAMs always on offer: once updates have taken four free
    cycles from a waiting scrub access, it goes first, the posted heads wait and the commit ports hold commits
    back, so every scrubber completes a pass and every posted write still lands."""
    from tb.full_load import IntakeGaps

    bench = await start(dut, 71)
    bench.scrub = True
    rng = bench.rng
    writes = []
    for number in range(16):
        writes.append((1, number, leaf_word([descriptor(number, 0, 16)])))
        for bank in range(16):
            writes.append((RULE_RAM, number * 16 + bank, rule_row(number * 16 + bank, 0)))
        writes.append((ROOT_RAM, number, root_entry(ref_leaf(number, 0), 0, 0x55)))
    await install(bench, writes)
    for ram, address, data in writes:
        bench.model.write(ram, address, encode_words(data, ram_codewords(ram)))
    gaps = IntakeGaps(3)
    free_words = list(range(16, WORDS))
    free_rows = list(range(16, ROWS))

    def policy(bench):
        if bench.cycle > 0:
            gaps.decide(bench.cycle - 1, bench.last_waiting)
        if len(bench.word_port) < 2:
            if bench.rng.random() < 0.1:
                number = bench.rng.randrange(16)
                bench.word_port.append((0, number, leaf_word([descriptor(number, 0, 16)]), 1))
            else:
                bench.word_port.append((0, bench.rng.choice(free_words), bench.rng.getrandbits(256), 0))
        if len(bench.rule_port) < 2:
            if bench.rng.random() < 0.1:
                address = bench.rng.randrange(256)
                bench.rule_port.append((address, rule_row(address, 0), 1))
            else:
                # posted rows to the bank of the rule scrubber's chosen access, or else of its next request,
                # so that they take its free cycles
                table = dut.u_rules.u_table
                chosen = int(table.table_scrub_chosen_q.value)
                bank = int((table.table_scrub_read_addr if chosen else table.table_scrub_req_addr).value) % 16
                bench.rule_port.append((bench.rng.choice(free_rows) * 16 + bank, bench.rng.getrandbits(384), 0))
        if not bench.root_port:
            number = bench.rng.randrange(16)
            bench.root_port.append((number, root_entry(ref_leaf(number, 0), 0, 0x55)))
        if not gaps.gap(bench.cycle, 1):
            return (LOOKUP, random_key(bench.rng, 0, bench.rng.randrange(16)))
        token = bench.token_due()
        return (TOKEN, token) if token else IDLE_SLOT

    bench.slot_policy = policy
    tables = scrubbers(dut)
    watched = (0, 1, RULE_RAM)
    aged = Counter()
    grants = Counter()
    passes = Counter()
    dut.acl_scrub_interval.value = 1
    # the root table and level 0 complete a pass, and the rule RAM's scrubber makes 64 accesses
    for _ in range(40 * max(WORDS, ROOT_ENTRIES)):
        await bench.step()
        value = int(dut.acl_scrub_pass.value)
        for ram in watched:
            table = tables[ram]
            grant = int(table.table_scrub_grant.value)
            grants[ram] += grant
            aged[ram] += int(table.table_scrub_aged.value) and grant
            passes[ram] += value >> ram & 1
        if passes[0] and passes[1] and grants[RULE_RAM] >= 64 and all(aged[ram] for ram in watched):
            break
    assert passes[0] and passes[1] and grants[RULE_RAM] >= 64, f"passes {dict(passes)}, grants {dict(grants)}"
    assert all(aged[ram] for ram in watched), f"aged accesses {dict(aged)}"
    dut.acl_scrub_interval.value = 0
    bench.slot_policy = lambda bench: IDLE_SLOT
    await bench.drain()
    dut._log.info("aged accesses %s, passes %s, grants %s, stats %s", dict(aged), dict(passes), dict(grants),
                  dict(bench.stats))
    assert bench.stats["posted_landed"] > 200 and bench.stats["match"] > 1000, bench.stats
    bench.compare_images()
    bench.finish()


@cocotb.test()
async def scrub_held_posted_lands(dut):
    """Keys in 31 of every 32 slots read bank 0 of a rule row with an uncorrectable codeword, so the rule RAM
    reports a key's event in almost every cycle. Bank 5 of the rows ahead of the rule scrubber holds
    uncorrectable words too, so each of its reads there has an event that waits behind the keys' events, which
    holds back the read of bank 6 after it. Posted rows to bank 6 wait in every cycle: they take four free cycles
    of bank 6 from the held read, which ages it, and every free cycle after that, because the aged read cannot
    be made until its event has gone out. No free cycle of bank 6 is left unused."""
    bench = await start(dut, 79)
    bench.scrub = True
    table = dut.u_rules.u_table
    held_bank = 5
    posted_bank = held_bank + 1
    gap = 32
    writes = [(ROOT_RAM, 0, root_entry(ref_leaf(0, 0), 0)),
              (1, 0, leaf_word([descriptor(0, 0, 1)])),
              (RULE_RAM, 0, rule_row(1, 0))]
    await install(bench, writes)
    damage(bench, RULE_RAM, 0, [(0, 3), (0, 40)])
    planted = range(1, min(ROWS, 9))
    for row in planted:
        damage(bench, RULE_RAM, row * 16 + held_bank, [(2, 7), (2, 61)])

    def policy(bench):
        while len(bench.rule_port) < 3:
            row = bench.rng.randrange(1, ROWS)
            bench.rule_port.append((row * 16 + posted_bank, bench.rng.getrandbits(384), 0))
        if bench.cycle % gap == gap - 1:
            return IDLE_SLOT
        return (LOOKUP, random_key(bench.rng, 0, 0))

    def probe():
        """Whether this cycle is a free cycle of the posted head's bank while an aged scrub read on that bank
        waits for its event, and whether the head lands in it."""
        if not int(table.table_scrub_chosen_q.value) or not int(table.table_posted_valid.value):
            return None
        bank = int(table.table_scrub_read_addr.value) % 16
        held = int(table.table_scrub_held_q.value) and not int(table.table_scrub_chosen_write_q.value)
        free = not (int(table.table_read.value) >> bank & 1) and not int(table.table_commit_write.value) and \
            not int(table.table_sweep_en.value)
        if not (held and int(table.table_scrub_aged.value) and free and
                int(table.table_posted_addr.value) % 16 == bank):
            return None
        return int(table.table_posted_land.value)

    bench.probe = probe
    bench.slot_policy = policy
    dut.acl_scrub_interval.value = 1
    reached = landed = 0
    for _ in range(gap * 4 * len(planted)):
        await bench.step()
        if bench.probed is not None:
            reached += 1
            landed += bench.probed
            bench.check(bench.probed, "free cycle of bank 6 left unused while an aged scrub read waited for its event "
                                      "and a posted row to the bank waited")
        if reached >= 24:
            break
    bench.probe = None
    dut.acl_scrub_interval.value = 0
    bench.slot_policy = lambda bench: IDLE_SLOT
    await bench.drain()
    dut._log.info("free cycles beside a held aged scrub read %d, posted rows landed in them %d, stats %s",
                  reached, landed, dict(bench.stats))
    assert reached >= 24, f"a held aged scrub read met a posted row to its free bank in {reached} cycles"
    assert bench.stats["event_ue"] > 150 and bench.stats["scrub_ue"] >= 2, bench.stats
    bench.compare_images()
    bench.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with commits and posted writes queued and keys in flight. A root commit, a posted word and a posted
    row offered in the first cycle after reset are taken; the sweep clears every RAM, the posted writes land once
    their RAM's sweep is done, a key in the first cycle after the sweep reads the cleared root, and the root commit
    goes into force by the next token."""
    bench = await start(dut, 73)
    forest = Forest(bench, word_share=0.3, row_share=0.3)
    for family in (0, 1):
        for number in range(6):
            forest.acl(family, number)
    await install(bench, forest.writes)
    forest.words_left = [WORDS - used for used in forest.next_word]
    forest.rows_left = ROWS - forest.next_row
    updates = Updates(bench, forest)
    bench.slot_policy = update_traffic(forest, updates, 0.5, token_rate=0.2)
    await bench.run(150)
    await bench.reset(garbage=False, first_writes=True)
    bench.stats.clear()
    key = Key(0, 5, 0, 0, 0, 0, 6)
    order = deque([(LOOKUP, key), "token"] + [(LOOKUP, key)] * 30)

    def first(bench):
        if not order:
            return IDLE_SLOT
        slot = order.popleft()
        if slot == "token":
            token = bench.token_due()
            return (TOKEN, token) if token else IDLE_SLOT
        return slot

    bench.slot_policy = first
    await bench.run(ANSWER_STAGE + 40)
    await bench.drain()
    assert bench.answers[0] == (key, (NO_MATCH, 0)), bench.answers[0]
    assert bench.answers[-1] == (key, (MATCH, 0x4321)), bench.answers[-1]
    assert bench.stats["tokens_root"] == 1 and sum(bench.posted_landed) == 2, bench.stats
    bench.compare_images()
    forest = Forest(bench, word_share=0.5, row_share=0.5)
    for family in (0, 1):
        for number in range(6):
            forest.acl(family, number)
    await install(bench, forest.writes)
    bench.slot_policy = traffic(forest)
    await bench.run(300)
    await bench.drain()
    bench.compare_images()
    bench.finish()

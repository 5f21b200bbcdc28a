"""Testbench environment for om_upd.

One coroutine steps every cycle at the falling clock edge: it reads the unit's
outputs (all registered), decides every input for the cycle, and books the
handshakes that complete at the next rising edge. Around the unit it plays host
memory (AXI4 slave with random latency and error injection), om_mem, om_dir,
om_spt, om_ecmp, om_acl and intake, and it checks every write, token and
completion against the reference model.
"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import upd_model as model

BEAT_BYTES = 32
FENCE_DRAIN_DELAY = 53
ECMP_COMMIT_QUEUE = 4
ECMP_POSTED_FIFO = 8
ACL_COMMIT_QUEUE = 4
ACL_POSTED_FIFO = 8


class CheckError(AssertionError):
    pass


class Knobs:
    """Ready probabilities and latencies; a test changes them as it goes."""

    def __init__(self):
        self.arready = 0.7
        self.read_latency = (1, 500)
        self.rvalid = 0.85
        self.awready = 0.6
        self.wready = 0.6
        self.write_latency = (1, 500)
        self.tok_ready = 0.5
        self.mem_ready = 0.8
        self.map_ready = 0.5
        self.rec_ready = 0.5
        self.spt_ready = 0.5
        self.flip_ready = 0.6
        self.land_delay = (1, 40)
        self.land_slow = 0.05
        self.land_slow_delay = (100, 300)
        self.stage_delay = (0, 20)
        self.copy_delay = (0, 30)
        self.grp_ready = 0.6
        self.mbr_ready = 0.7
        self.member_land_delay = (1, 12)
        self.member_land_slow = 0.03
        self.member_land_slow_delay = (100, 300)
        self.acl_root_ready = 0.6
        self.acl_word_ready = 0.7
        self.acl_rule_ready = 0.7
        self.acl_land_delay = (1, 30)
        self.acl_land_slow = 0.05
        self.acl_land_slow_delay = (100, 300)
        # levels whose write channel is not ready, and levels whose posted writes do not land
        self.mem_block_levels = set()
        # writes each listed level may still take; a level absent from it is unlimited
        self.mem_level_budget = {}
        self.land_hold_levels = set()


class ReadRequest:
    """One AR request: raised is the first cycle ARVALID was seen, accepted the cycle of its handshake."""

    def __init__(self, address, beats, raised, accepted):
        self.address = address
        self.beats = beats
        self.raised = raised
        self.accepted = accepted

    def __repr__(self):
        return f"read({self.address:#x}+{self.beats}, raised {self.raised}, accepted {self.accepted})"


class HostMemory:
    def __init__(self):
        self.beats = {}
        self.read_errors = {}

    def write(self, address, beat, resp=model.RESP_OKAY):
        self.beats[address] = beat
        if resp == model.RESP_OKAY:
            self.read_errors.pop(address, None)
        else:
            self.read_errors[address] = resp

    def read(self, address):
        return self.beats.get(address, 0), self.read_errors.get(address, model.RESP_OKAY)


class UpdEnv:
    def __init__(self, dut, seed, geometry=model.SIM_GEOMETRY, cmd_size=6, cpl_size=3,
                 cmd_base=0x0001_2345_6000, cpl_base=0x0000_0ABC_DE00):
        self.dut = dut
        self.rng = random.Random(seed)
        self.geometry = geometry
        self.knobs = Knobs()
        self.host = HostMemory()
        self.cycle = 0

        # software side of the register interface
        self.rst_n = 0
        self.init_done = 0
        self.ring_en = 1
        self.cmd_base = cmd_base
        self.cmd_size = cmd_size
        self.cmd_prod = 0
        self.cpl_base = cpl_base
        self.cpl_size = cpl_size
        self.cpl_cons = 0
        self.cons_wdata = 0
        self.pulses = set()
        # the cycle in which each pulse was last driven, so it is seen at the next rising edge
        self.pulse_cycles = {}
        self.auto_consume = True
        # Channel order: a commit never goes ahead of an earlier posted write; on the channels named here, a posted
        # write may go ahead of earlier commits that are still held.
        self.posted_may_pass_commits = set()
        self.consume_delay = (0, 30)
        self.consume_at = None

        # host memory ports
        self.read_bursts = deque()
        self.r_beat = None
        self.ar_requests = []
        self.ar_raised = None
        self.write_addresses = deque()
        self.write_data = deque()
        self.write_responses = deque()
        self.b_beat = None
        self.b_errors = deque()
        self.completion_writes = 0

        # unit models
        self.posted = [deque() for _ in range(model.LEVELS)]
        self.node_commits = [deque() for _ in range(model.LEVELS)]
        self.map_queue = deque()
        self.rec_queue = deque()
        self.spt_queue = deque()
        self.flip_queue = deque()
        self.grp_commits = deque()
        self.mbr_commits = deque()
        self.mbr_posted = deque()
        self.root_commits = deque()
        self.aclw_commits = [deque() for _ in range(model.ACL_LEVELS)]
        self.aclw_posted = [deque() for _ in range(model.ACL_LEVELS)]
        self.rule_commits = deque()
        self.rule_posted = deque()
        self.flip_entries = []
        self.flip_busy = False
        self.flip_busy_until = None
        self.flip_staged = False
        self.flip_staged_at = None
        self.flip_unstage_at = None
        self.drains = deque()
        self.flip_copying = False
        self.resetting = False
        self.tok_hold = 0
        self.tok_until = None

        # expectations
        self.expect = {name: deque() for name in ("mem", "map", "rec", "spt", "flip", "grp", "mbr", "root",
                                                  "aclw", "rule", "tok", "cpl")}
        self.unlanded = set()
        self.max_seen = -1
        self.seq_base = 0
        self.cpl_prod = 0
        self.cpl_phase = 1

        # observations
        self.trace = []
        self.log = []
        self.counts = dict(command=0, cpl_event=0, halt_event=0, cpl_error=0, reset_event=0,
                           b_okay=0, b_error=0, tokens=0, members=0, posted=0, ar=0,
                           member_posted=0, member_landed=0, acl_posted=0, acl_landed=0)
        self.groups = []
        self.member_landings = []
        self.acl_landings = []
        self.r_beats = []
        self.b_handshakes = []
        self.aw_handshakes = []
        self.cons_trace = []
        self.reads_before_init = 0
        self.halted = 0
        self.halt_code = 0
        self.halt_opcode = 0
        self.cmd_cons = 0
        self.dut_cpl_prod = 0
        self.reset_done = 1
        self.idle = 0

    # ------------------------------------------------------------------ setup
    async def start(self, reset_cycles=8, doorbell_first_cycle=None):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self._drive_idle()
        self.dut.rst_n.value = 0
        self.first_cycle_action = doorbell_first_cycle
        self.reset_cycles = reset_cycles
        cocotb.start_soon(self._run())
        await self.cycles(reset_cycles + 2)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        self.dump_state()
        raise CheckError(f"timed out after {limit} cycles waiting for {what}")

    def dump_state(self):
        """Log the unit's internal state and the recent trace, for a hang."""
        for line in self.trace[-40:]:
            self.dut._log.info("trace %s", line)
        probes = ("u_dec.state_q", "u_dec.cons_q", "u_dec.stage_count_q", "u_dec.release_q",
                  "u_seq.queue_count_q", "u_seq.head_valid_q", "u_seq.head_bit_q", "u_seq.group_q",
                  "u_seq.closed_q", "u_cpl.pending_count_q", "u_cpl.drained_q", "u_cpl.hold_q",
                  "u_cpl.busy_q", "u_ctl.halted_q", "u_ctl.reset_active_q")
        for probe in probes:
            handle = self.dut
            try:
                for part in probe.split("."):
                    handle = getattr(handle, part)
                self.dut._log.info("state %s = %s", probe, handle.value)
            except AttributeError:
                self.dut._log.info("state %s is not visible", probe)
        self.dut._log.info("expect %s", {name: len(queue) for name, queue in self.expect.items()})
        self.dut._log.info("drains %d, flip busy %s staged %s", len(self.drains), self.flip_busy,
                           self.flip_staged)

    def pulse(self, name):
        self.pulses.add(name)

    def _drive_idle(self):
        dut = self.dut
        for name in ("upd_init_done", "upd_ring_en", "upd_ring_reset", "upd_restart",
                     "upd_doorbell", "upd_cmd_cons_wr", "m_axi_arready", "m_axi_rvalid",
                     "m_axi_rlast", "m_axi_awready", "m_axi_wready", "m_axi_bvalid",
                     "upd_tok_ready", "upd_fence_drained", "mem_wr_ready", "mem_map_wr_ready",
                     "dir_rec_wr_ready", "dir_flip_wr_ready", "dir_flip_staged",
                     "dir_flip_busy", "spt_wr_ready", "ecmp_grp_wr_ready", "ecmp_mbr_wr_ready",
                     "ecmp_posted_landed", "acl_root_wr_ready", "acl_word_wr_ready", "acl_rule_wr_ready"):
            getattr(dut, name).value = 0
        for name in ("upd_cmd_base", "upd_cmd_size", "upd_cmd_prod", "upd_cmd_cons_wdata",
                     "upd_cpl_base", "upd_cpl_size", "upd_cpl_cons", "m_axi_rid", "m_axi_rdata",
                     "m_axi_rresp", "m_axi_bid", "m_axi_bresp", "mem_posted_landed",
                     "acl_posted_landed"):
            getattr(dut, name).value = 0

    # ------------------------------------------------------------- expectations
    def add_events(self, events):
        for event in events:
            event.seq += self.seq_base
            if event.kind in ("mem", "map", "rec", "spt", "flip", "grp", "mbr", "root", "aclw", "rule"):
                self.expect[event.kind].append(event)
            if model.is_posted(event):
                self.unlanded.add(event.seq)
            token = model.token_of(event)
            if token is not None:
                self.expect["tok"].append((token, event))
            if event.kind in ("fence", "error"):
                event.drained = False
                self.expect["cpl"].append(event)

    def new_model(self, origin_index=0, ring_size_bits=None):
        self.seq_base = self.next_seq()
        return model.RingModel(self.geometry, ring_size_bits or self.cmd_size, origin_index)

    def next_seq(self):
        last = self.seq_base - 1
        for queue in self.expect.values():
            for item in queue:
                event = item[1] if isinstance(item, tuple) else item
                last = max(last, event.seq)
        return max(last, self.max_seen) + 1

    def expect_empty(self):
        return all(not queue for queue in self.expect.values())

    def cut_after(self, seq, strict):
        """Drop expectations past seq. Strict: nothing past seq may have been done."""
        if strict and self.max_seen > seq:
            raise CheckError(f"event {self.max_seen} was done past the stop at {seq}")
        for name, queue in self.expect.items():
            kept = deque()
            for item in queue:
                event = item[1] if isinstance(item, tuple) else item
                if event.seq <= seq:
                    kept.append(item)
                elif model.is_posted(event):
                    self.unlanded.discard(event.seq)
            self.expect[name] = kept

    def cut_at_stop(self, reason):
        """After a stop that cuts commands: what was done must be a prefix of the expected events."""
        done = self.max_seen
        self.note(f"{reason} after event {done}")
        for name, queue in self.expect.items():
            for item in queue:
                event = item[1] if isinstance(item, tuple) else item
                if event.seq <= done and name != "cpl":
                    raise CheckError(f"{name} {event} before the last done event {done} was skipped")
        if self.flip_entries:
            raise CheckError(f"a flip was cut in half by the {reason}")
        self.cut_after(done, strict=False)

    def cut_at_reset(self):
        """After a ring reset: what was done is a prefix, and the pending completions are gone."""
        self.cut_at_stop("ring reset")
        self.expect["cpl"].clear()

    # ---------------------------------------------------------------- the loop
    def _value(self, name):
        return int(getattr(self.dut, name).value)

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            try:
                self._step()
            except CheckError:
                for line in self.trace[-60:]:
                    self.dut._log.info("trace %s", line)
                raise
            self.cycle += 1

    def note(self, text):
        self.trace.append(f"{self.cycle}: {text}")
        if len(self.trace) > 400:
            del self.trace[:200]

    def _rand(self, probability):
        return self.rng.random() < probability

    def _step(self):
        dut = self.dut
        knobs = self.knobs
        now = self.cycle

        if self.cycle == self.reset_cycles:
            self.rst_n = 1
            if self.first_cycle_action:
                self.first_cycle_action(self)
        dut.rst_n.value = self.rst_n

        out = {name: self._value(name) for name in (
            "m_axi_arvalid", "m_axi_arlen", "m_axi_rready", "m_axi_awvalid", "m_axi_wvalid",
            "m_axi_bready", "upd_tok_valid", "upd_tok_mask", "mem_wr_valid",
            "mem_wr_level", "mem_wr_tile", "mem_wr_word", "mem_wr_commit", "mem_map_wr_valid",
            "mem_map_wr_level", "mem_map_wr_tile", "mem_map_wr_engine", "dir_rec_wr_valid",
            "dir_rec_wr_slot", "dir_flip_wr_valid", "dir_flip_wr_bucket", "dir_flip_wr_d0",
            "dir_flip_wr_d1", "dir_flip_wr_last", "spt_wr_valid", "spt_wr_table", "spt_wr_index",
            "upd_halted", "upd_halt_code", "upd_halt_opcode", "upd_cmd_cons", "upd_cpl_prod",
            "upd_reset_done", "upd_idle", "upd_cpl_event", "upd_halt_event",
            "upd_cpl_wr_error_event", "upd_reset_done_event", "upd_write_waiting",
            "upd_cnt_command", "ecmp_grp_wr_valid", "ecmp_grp_wr_group", "ecmp_mbr_wr_valid",
            "ecmp_mbr_wr_word", "ecmp_mbr_wr_commit", "acl_root_wr_valid", "acl_root_wr_index",
            "acl_word_wr_valid", "acl_word_wr_level", "acl_word_wr_word", "acl_word_wr_commit",
            "acl_rule_wr_valid", "acl_rule_wr_addr", "acl_rule_wr_commit")}
        self.halted = out["upd_halted"]
        self.halt_code = out["upd_halt_code"]
        self.halt_opcode = out["upd_halt_opcode"]
        self.cmd_cons = out["upd_cmd_cons"]
        self.dut_cpl_prod = out["upd_cpl_prod"]
        self.reset_done = out["upd_reset_done"]
        self.idle = out["upd_idle"]
        if self.rst_n:
            self.cons_trace.append((now, self.cmd_cons))
            if len(self.cons_trace) > 20000:
                del self.cons_trace[:10000]
            self.counts["command"] += out["upd_cnt_command"]
            self.counts["cpl_event"] += out["upd_cpl_event"]
            self.counts["halt_event"] += out["upd_halt_event"]
            self.counts["cpl_error"] += out["upd_cpl_wr_error_event"]
            self.counts["reset_event"] += out["upd_reset_done_event"]
        waiting = (out["upd_tok_valid"] or out["mem_wr_valid"] or out["mem_map_wr_valid"] or
                   out["dir_rec_wr_valid"] or out["dir_flip_wr_valid"] or out["spt_wr_valid"] or
                   out["ecmp_grp_wr_valid"] or out["ecmp_mbr_wr_valid"] or out["acl_root_wr_valid"] or
                   out["acl_word_wr_valid"] or out["acl_rule_wr_valid"])
        if waiting and not out["upd_write_waiting"]:
            raise CheckError(f"cycle {now}: a write or token is pending but upd_write_waiting is low")

        # register interface
        dut.upd_init_done.value = self.init_done
        dut.upd_ring_en.value = self.ring_en
        dut.upd_cmd_base.value = self.cmd_base
        dut.upd_cmd_size.value = self.cmd_size
        dut.upd_cmd_prod.value = self.cmd_prod
        dut.upd_cpl_base.value = self.cpl_base
        dut.upd_cpl_size.value = self.cpl_size
        dut.upd_cmd_cons_wdata.value = self.cons_wdata
        for name in sorted(self.pulses):
            self.note(f"pulse {name}")
            self.pulse_cycles[name] = now
        if "upd_ring_reset" in self.pulses:
            self.resetting = True
        elif self.resetting and self.reset_done and out["upd_reset_done_event"]:
            self.resetting = False
        for name in ("upd_ring_reset", "upd_restart", "upd_doorbell", "upd_cmd_cons_wr"):
            getattr(dut, name).value = 1 if name in self.pulses else 0
        self.pulses.clear()
        if self.auto_consume and self.cpl_cons != self.dut_cpl_prod:
            if self.consume_at is None:
                self.consume_at = now + self.rng.randint(*self.consume_delay)
            elif now >= self.consume_at:
                self.cpl_cons = self.dut_cpl_prod
                self.consume_at = None
        dut.upd_cpl_cons.value = self.cpl_cons

        if not self.rst_n:
            return

        self._host_read(out, now)
        self._host_write(out, now)
        self._units(out, now)

    # ------------------------------------------------------------ host memory
    def _host_read(self, out, now):
        dut = self.dut
        knobs = self.knobs
        arready = 1 if self._rand(knobs.arready) else 0
        dut.m_axi_arready.value = arready
        # a request is raised in the first cycle ARVALID is seen high after reset or a handshake
        if out["m_axi_arvalid"] and self.ar_raised is None:
            self.ar_raised = now
        if out["m_axi_arvalid"] and arready:
            address = int(dut.m_axi_araddr.value)
            beats = out["m_axi_arlen"] + 1
            self.ar_requests.append(ReadRequest(address, beats, self.ar_raised, now))
            self.ar_raised = None
            if not self.init_done:
                self.reads_before_init += 1
            ring_end = self.cmd_base + (BEAT_BYTES << self.cmd_size)
            if address < self.cmd_base or address + beats * BEAT_BYTES > ring_end:
                raise CheckError(f"read burst {address:#x}+{beats} leaves the command ring")
            self.counts["ar"] += 1
            self.read_bursts.append([address, beats, 0, now + self.rng.randint(*knobs.read_latency)])

        if self.r_beat is None and self.read_bursts and self.read_bursts[0][3] <= now:
            if self._rand(knobs.rvalid):
                burst = self.read_bursts[0]
                data, resp = self.host.read(burst[0] + burst[2] * BEAT_BYTES)
                last = burst[2] == burst[1] - 1
                self.r_beat = (data, resp, last)
                burst[2] += 1
                if last:
                    self.read_bursts.popleft()
        if self.r_beat is not None:
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rdata.value = self.r_beat[0]
            dut.m_axi_rresp.value = self.r_beat[1]
            dut.m_axi_rlast.value = 1 if self.r_beat[2] else 0
            if out["m_axi_rready"]:
                self.r_beats.append(now)
                self.r_beat = None
        else:
            dut.m_axi_rvalid.value = 0
            dut.m_axi_rlast.value = 0

    def _host_write(self, out, now):
        dut = self.dut
        knobs = self.knobs
        awready = 1 if self._rand(knobs.awready) else 0
        wready = 1 if self._rand(knobs.wready) else 0
        dut.m_axi_awready.value = awready
        dut.m_axi_wready.value = wready
        if out["m_axi_awvalid"] and awready:
            self.aw_handshakes.append(now)
            self.write_addresses.append(int(dut.m_axi_awaddr.value))
        if out["m_axi_wvalid"] and wready:
            self.write_data.append(int(dut.m_axi_wdata.value))
        while self.write_addresses and self.write_data:
            address = self.write_addresses.popleft()
            data = self.write_data.popleft()
            self.host.write(address, data)
            resp = self.b_errors.popleft() if self.b_errors else model.RESP_OKAY
            self._completion_written(address, data, resp)
            self.write_responses.append((now + self.rng.randint(*knobs.write_latency), resp))

        if self.b_beat is None and self.write_responses and self.write_responses[0][0] <= now:
            self.b_beat = self.write_responses.popleft()[1]
        if self.b_beat is not None:
            dut.m_axi_bvalid.value = 1
            dut.m_axi_bresp.value = self.b_beat
            if out["m_axi_bready"]:
                self.b_handshakes.append((now, self.b_beat))
                if self.b_beat == model.RESP_OKAY:
                    self.counts["b_okay"] += 1
                    self.cpl_prod = (self.cpl_prod + 1) % (1 << self.cpl_size)
                    if self.cpl_prod == 0:
                        self.cpl_phase ^= 1
                else:
                    self.counts["b_error"] += 1
                self.b_beat = None
        else:
            dut.m_axi_bvalid.value = 0

    def _completion_written(self, address, data, resp):
        self.completion_writes += 1
        slot, rest = divmod(address - self.cpl_base, BEAT_BYTES)
        if rest or not 0 <= slot < (1 << self.cpl_size):
            raise CheckError(f"completion written at {address:#x}, outside the completion ring")
        if slot != self.cpl_prod:
            raise CheckError(f"completion written to slot {slot}, expected {self.cpl_prod}")
        if slot == (self.cpl_cons - 1) % (1 << self.cpl_size):
            raise CheckError("completion written into a full completion ring")
        if not self.expect["cpl"]:
            raise CheckError(f"unexpected completion {data:#x}")
        seen = (model.field(data, 0, 64), model.field(data, 64, 32), model.field(data, 96, 8),
                model.field(data, 104, 8), model.field(data, 128, 1))
        # a ring reset may drop pending completions that cannot be written
        while self.resetting and len(self.expect["cpl"]) > 1:
            cookie, index, code, opcode = model.completion_of(self.expect["cpl"][0])
            if seen == (cookie, index, code, opcode, self.cpl_phase):
                break
            self.note(f"completion {self.expect['cpl'][0]} dropped by the ring reset")
            self.expect["cpl"].popleft()
        event = self.expect["cpl"].popleft()
        cookie, index, code, opcode = model.completion_of(event)
        expected = (cookie, index, code, opcode, self.cpl_phase)
        if seen != expected or data >> 129 or model.field(data, 112, 16):
            raise CheckError(f"completion {seen} (raw {data:#x}), expected {expected} for {event}")
        if not event.drained:
            raise CheckError(f"cycle {self.cycle}: completion of {event} written before its drain")
        self.note(f"completion {event} resp {resp}")
        self.log.append(("cpl", event.seq, self.cycle))
        if resp != model.RESP_OKAY and event.kind == "fence":
            # the block keeps it and writes it again to the same slot after a restart
            self.expect["cpl"].appendleft(event)

    # ------------------------------------------------------------ unit models
    def _units(self, out, now):
        dut = self.dut
        knobs = self.knobs

        # intake takes tokens in its gaps
        window = self.tok_hold <= now and (self.tok_until is None or now < self.tok_until)
        tok_ready = 1 if (window and self._rand(knobs.tok_ready)) else 0
        dut.upd_tok_ready.value = tok_ready
        if out["upd_tok_valid"] and tok_ready:
            self._token(out["upd_tok_mask"], now)

        drained = 1 if self.drains and self.drains[0][0] <= now else 0
        if drained:
            self.drains.popleft()[1].drained = True
        dut.upd_fence_drained.value = drained

        # om_mem writes and landing
        mem_ready = 1 if self._rand(knobs.mem_ready) else 0
        if out["mem_wr_level"] in knobs.mem_block_levels:
            mem_ready = 0
        if knobs.mem_level_budget.get(out["mem_wr_level"], 1) <= 0:
            mem_ready = 0
        dut.mem_wr_ready.value = mem_ready
        if out["mem_wr_valid"] and mem_ready:
            if out["mem_wr_level"] in knobs.mem_level_budget:
                knobs.mem_level_budget[out["mem_wr_level"]] -= 1
            event = self._take("mem", dict(level=out["mem_wr_level"], tile=out["mem_wr_tile"],
                                           word=out["mem_wr_word"], commit=out["mem_wr_commit"],
                                           data=int(dut.mem_wr_data.value)))
            if event.commit:
                self.node_commits[event.level].append(event)
            else:
                queue = self.posted[event.level]
                delay = (self.rng.randint(*knobs.land_slow_delay) if self._rand(knobs.land_slow)
                         else self.rng.randint(*knobs.land_delay))
                land = now + delay
                if queue:
                    land = max(land, queue[-1][0] + 1)
                queue.append((land, event.seq))
                self.counts["posted"] += 1
        landed = 0
        for level in range(model.LEVELS):
            queue = self.posted[level]
            if queue and queue[0][0] <= now and level not in knobs.land_hold_levels:
                landed |= 1 << level
                self.unlanded.discard(queue.popleft()[1])
        dut.mem_posted_landed.value = landed

        # tile reassign queue
        map_ready = 1 if self._rand(knobs.map_ready) else 0
        dut.mem_map_wr_ready.value = map_ready
        if out["mem_map_wr_valid"] and map_ready:
            self.map_queue.append(self._take("map", dict(
                level=out["mem_map_wr_level"], tile=out["mem_map_wr_tile"],
                engine=out["mem_map_wr_engine"])))

        # bin records
        rec_ready = 1 if self._rand(knobs.rec_ready) else 0
        dut.dir_rec_wr_ready.value = rec_ready
        if out["dir_rec_wr_valid"] and rec_ready:
            self.rec_queue.append(self._take("rec", dict(
                slot=out["dir_rec_wr_slot"], data=int(dut.dir_rec_wr_data.value))))

        # short-prefix and VRF default entries
        spt_ready = 1 if self._rand(knobs.spt_ready) else 0
        dut.spt_wr_ready.value = spt_ready
        if out["spt_wr_valid"] and spt_ready:
            self.spt_queue.append(self._take("spt", dict(
                table=out["spt_wr_table"], index=out["spt_wr_index"],
                data=int(dut.spt_wr_data.value))))

        # displacement flip staging and copy
        if self.flip_staged_at is not None and self.flip_staged_at <= now:
            self.flip_staged = True
            self.flip_staged_at = None
        if self.flip_unstage_at is not None and self.flip_unstage_at <= now:
            self.flip_staged = False
            self.flip_unstage_at = None
        if self.flip_busy_until is not None and self.flip_busy_until <= now:
            self.flip_busy = False
            self.flip_busy_until = None
            self.flip_copying = False
        dut.dir_flip_staged.value = 1 if self.flip_staged else 0
        dut.dir_flip_busy.value = 1 if self.flip_busy else 0
        flip_ready = 1 if self._rand(knobs.flip_ready) else 0
        dut.dir_flip_wr_ready.value = flip_ready
        if out["dir_flip_wr_valid"] and flip_ready:
            if not self.flip_entries:
                if self.flip_busy:
                    raise CheckError(f"cycle {now}: flip entry while the previous flip is busy")
                self.flip_busy = True
            self.flip_entries.append((out["dir_flip_wr_bucket"], out["dir_flip_wr_d0"],
                                      out["dir_flip_wr_d1"]))
            if out["dir_flip_wr_last"]:
                event = self._take("flip", dict(entries=self.flip_entries))
                self.flip_entries = []
                self.flip_queue.append(event)
                self.flip_staged_at = now + 1 + self.rng.randint(*knobs.stage_delay)
            elif len(self.flip_entries) > model.FLIP_MAX:
                raise CheckError("flip without a last entry")

        self._ecmp(out, now)
        self._acl(out, now)

    def _ecmp(self, out, now):
        """om_ecmp's side: two commit queues of four, and a FIFO of posted member words."""
        dut = self.dut
        knobs = self.knobs
        grp_ready = 1 if (self._rand(knobs.grp_ready) and
                          len(self.grp_commits) < ECMP_COMMIT_QUEUE) else 0
        dut.ecmp_grp_wr_ready.value = grp_ready
        if out["ecmp_grp_wr_valid"] and grp_ready:
            self.grp_commits.append(self._take("grp", dict(
                group=out["ecmp_grp_wr_group"], data=int(dut.ecmp_grp_wr_data.value))))

        # the channel carries both kinds, and either may find its queue full
        room = (len(self.mbr_commits) < ECMP_COMMIT_QUEUE if out["ecmp_mbr_wr_commit"] else
                len(self.mbr_posted) < ECMP_POSTED_FIFO)
        mbr_ready = 1 if (self._rand(knobs.mbr_ready) and room) else 0
        dut.ecmp_mbr_wr_ready.value = mbr_ready
        if out["ecmp_mbr_wr_valid"] and mbr_ready:
            event = self._take("mbr", dict(word=out["ecmp_mbr_wr_word"], commit=out["ecmp_mbr_wr_commit"],
                                           data=int(dut.ecmp_mbr_wr_data.value)))
            if event.commit:
                self.mbr_commits.append(event)
            else:
                delay = (self.rng.randint(*knobs.member_land_slow_delay) if self._rand(knobs.member_land_slow)
                         else self.rng.randint(*knobs.member_land_delay))
                land = now + delay
                if self.mbr_posted:
                    land = max(land, self.mbr_posted[-1][0] + 1)
                self.mbr_posted.append((land, event.seq))
                self.counts["member_posted"] += 1
        landed = 0
        if self.mbr_posted and self.mbr_posted[0][0] <= now:
            landed = 1
            seq = self.mbr_posted.popleft()[1]
            self.unlanded.discard(seq)
            self.member_landings.append((seq, now))
            self.counts["member_landed"] += 1
        dut.ecmp_posted_landed.value = landed

    def _acl_posted(self, queue, now):
        knobs = self.knobs
        delay = (self.rng.randint(*knobs.acl_land_slow_delay) if self._rand(knobs.acl_land_slow)
                 else self.rng.randint(*knobs.acl_land_delay))
        land = now + delay
        if queue:
            land = max(land, queue[-1][0] + 1)
        return land

    def _acl(self, out, now):
        """om_acl's side: a commit queue of four per RAM, a FIFO of posted writes per level and for the rules."""
        dut = self.dut
        knobs = self.knobs
        root_ready = 1 if (self._rand(knobs.acl_root_ready) and
                           len(self.root_commits) < ACL_COMMIT_QUEUE) else 0
        dut.acl_root_wr_ready.value = root_ready
        if out["acl_root_wr_valid"] and root_ready:
            self.root_commits.append(self._take("root", dict(
                index=out["acl_root_wr_index"], data=int(dut.acl_root_wr_data.value))))

        # the word port is ready by the level of the word on it
        level = out["acl_word_wr_level"]
        room = (len(self.aclw_commits[level]) < ACL_COMMIT_QUEUE if out["acl_word_wr_commit"] else
                len(self.aclw_posted[level]) < ACL_POSTED_FIFO)
        word_ready = 1 if (self._rand(knobs.acl_word_ready) and room) else 0
        dut.acl_word_wr_ready.value = word_ready
        if out["acl_word_wr_valid"] and word_ready:
            event = self._take("aclw", dict(level=level, word=out["acl_word_wr_word"],
                                            commit=out["acl_word_wr_commit"],
                                            data=int(dut.acl_word_wr_data.value)))
            if event.commit:
                self.aclw_commits[level].append(event)
            else:
                queue = self.aclw_posted[level]
                queue.append((self._acl_posted(queue, now), event.seq))
                self.counts["acl_posted"] += 1

        room = (len(self.rule_commits) < ACL_COMMIT_QUEUE if out["acl_rule_wr_commit"] else
                len(self.rule_posted) < ACL_POSTED_FIFO)
        rule_ready = 1 if (self._rand(knobs.acl_rule_ready) and room) else 0
        dut.acl_rule_wr_ready.value = rule_ready
        if out["acl_rule_wr_valid"] and rule_ready:
            event = self._take("rule", dict(addr=out["acl_rule_wr_addr"], commit=out["acl_rule_wr_commit"],
                                            data=int(dut.acl_rule_wr_data.value)))
            if event.commit:
                self.rule_commits.append(event)
            else:
                self.rule_posted.append((self._acl_posted(self.rule_posted, now), event.seq))
                self.counts["acl_posted"] += 1

        landed = 0
        for number, queue in enumerate(self.aclw_posted + [self.rule_posted]):
            if queue and queue[0][0] <= now:
                landed |= 1 << number
                seq = queue.popleft()[1]
                self.unlanded.discard(seq)
                self.acl_landings.append((seq, now))
                self.counts["acl_landed"] += 1
        dut.acl_posted_landed.value = landed

    def _take(self, channel, seen):
        queue = self.expect[channel]
        if not queue:
            raise CheckError(f"cycle {self.cycle}: unexpected {channel} write {seen}")
        index = 0
        if channel in self.posted_may_pass_commits and seen.get("commit") == 0:
            # a posted write may go ahead of held commits on a shared channel, never of earlier posted writes
            while index < len(queue) and queue[index].commit:
                index += 1
            if index == len(queue):
                raise CheckError(f"cycle {self.cycle}: unexpected posted {channel} write {seen}")
        event = queue[index]
        del queue[index]
        expected = {name: getattr(event, name) for name in seen}
        if expected != seen:
            raise CheckError(f"cycle {self.cycle}: {channel} write {seen}, expected {event}")
        self.max_seen = max(self.max_seen, event.seq)
        self.log.append((channel, event.seq, self.cycle))
        self.note(f"{channel} {event}")
        return event

    def _token(self, mask, now):
        members = model.token_members(mask)
        self.counts["tokens"] += 1
        self.counts["members"] += len(members)
        self.note(f"token {mask:#x}")
        if len(self.expect["tok"]) < len(members):
            raise CheckError(f"cycle {now}: token {mask:#x} with more members than commits expected")
        group = [self.expect["tok"].popleft() for _ in members]
        if sorted(bit for bit, _ in group) != members:
            raise CheckError(f"cycle {now}: token {mask:#x}, expected the group "
                             f"{[(bit, str(event)) for bit, event in group]}")
        rams = [model.token_ram(bit) for bit, _ in group]
        if len(set(rams)) != len(rams):
            raise CheckError(f"cycle {now}: token {mask:#x} retires one commit queue twice")
        if self.expect["tok"] and self.expect["tok"][0][1].command == group[-1][1].command:
            raise CheckError(f"cycle {now}: token {mask:#x} ends inside the command of {group[-1][1]}")
        self.groups.append([event.seq for _, event in group])
        for position, (bit, event) in enumerate(group):
            self._member(bit, event, now, last=position == len(group) - 1)

    def _member(self, bit, event, now, last):
        pending = [seq for seq in self.unlanded if seq < event.seq]
        if pending:
            raise CheckError(f"cycle {now}: token for {event} before posted writes {sorted(pending)[:4]} landed")
        self.max_seen = max(self.max_seen, event.seq)
        self.log.append(("tok", event.seq, now))

        # the unit applies the head of its queue: the data must be there already
        if bit < model.TOK_MAP_LSB:
            queue = self.node_commits[bit - model.TOK_NODE_LSB]
        elif bit < model.TOK_RECORD:
            queue = self.map_queue
        elif bit == model.TOK_RECORD:
            queue = self.rec_queue
        elif bit in (model.TOK_SPT, model.TOK_VDEF):
            queue = self.spt_queue
        elif bit == model.TOK_FLIP:
            queue = self.flip_queue
            if not self.flip_staged:
                raise CheckError(f"cycle {now}: FLIP token before the flip was staged")
        elif bit == model.TOK_GROUP:
            queue = self.grp_commits
        elif bit == model.TOK_MEMBER:
            queue = self.mbr_commits
        elif bit == model.TOK_ACL_ROOT:
            queue = self.root_commits
        elif model.TOK_ACL_LEVEL_LSB <= bit < model.TOK_ACL_RULE:
            queue = self.aclw_commits[bit - model.TOK_ACL_LEVEL_LSB]
        elif bit == model.TOK_ACL_RULE:
            queue = self.rule_commits
        else:
            queue = None
            if not last:
                raise CheckError(f"cycle {now}: a fence is not the last member of its group")
            if self.flip_copying:
                raise CheckError(f"cycle {now}: FENCE token while an earlier flip is still copied")
            self.drains.append((now + FENCE_DRAIN_DELAY, event))
        if queue is not None:
            if not queue or queue[0] is not event:
                raise CheckError(f"cycle {now}: token for {event} but its unit holds "
                                 f"{queue[0] if queue else 'nothing'}")
            queue.popleft()
        if bit == model.TOK_FLIP:
            self.flip_unstage_at = now + 2
            self.flip_busy_until = now + 2 + len(event.entries) + self.rng.randint(*self.knobs.copy_delay)
            self.flip_copying = True

    def clear_models(self):
        """Forget everything in flight, as after a power-up reset of the whole block."""
        self.read_bursts.clear()
        self.r_beat = None
        self.ar_raised = None
        self.write_addresses.clear()
        self.write_data.clear()
        self.write_responses.clear()
        self.b_beat = None
        for queue in self.posted + self.node_commits + self.aclw_commits + self.aclw_posted:
            queue.clear()
        for queue in (self.map_queue, self.rec_queue, self.spt_queue, self.flip_queue, self.drains,
                      self.grp_commits, self.mbr_commits, self.mbr_posted, self.root_commits,
                      self.rule_commits, self.rule_posted):
            queue.clear()
        self.flip_entries = []
        self.flip_busy = False
        self.flip_busy_until = None
        self.flip_staged = False
        self.flip_staged_at = None
        self.flip_unstage_at = None
        self.flip_copying = False
        self.resetting = False
        for queue in self.expect.values():
            queue.clear()
        self.unlanded.clear()
        self.cpl_prod = 0
        self.cpl_phase = 1
        self.cpl_cons = 0
        self.consume_at = None

    # --------------------------------------------------------- end-of-test
    def units_empty(self):
        return (not any(self.posted) and not any(self.node_commits) and not self.map_queue
                and not self.rec_queue and not self.spt_queue and not self.flip_queue
                and not self.grp_commits and not self.mbr_commits and not self.mbr_posted
                and not self.root_commits and not any(self.aclw_commits) and not any(self.aclw_posted)
                and not self.rule_commits and not self.rule_posted
                and not self.flip_entries and not self.drains and not self.write_responses
                and self.b_beat is None)

    async def settle(self, limit=40000):
        await self.wait_for(lambda: self.expect_empty() and self.units_empty(), limit,
                            "every expected write, token and completion")
        await self.wait_for(lambda: self.idle, 200, "upd_idle")


class Software:
    """The driver's view of the command ring: posts commands, rings the doorbell."""

    def __init__(self, env, origin_index=0):
        self.env = env
        self.stream = []
        self.origin_index = origin_index
        self.prod = origin_index
        self.model = env.new_model(origin_index)

    @property
    def ring_beats(self):
        return 1 << self.env.cmd_size

    def index_of(self, position):
        return (self.origin_index + position) % self.ring_beats

    def address_of(self, position):
        return self.env.cmd_base + self.index_of(position) * BEAT_BYTES

    def space(self):
        return (self.env.cmd_cons - self.prod - 1) % self.ring_beats

    async def post(self, beats, resps=None, doorbell=True, feed=True, limit=20000):
        """Write one command's beats (resps: beat number -> injected read response)."""
        await self.env.wait_for(lambda: self.space() >= len(beats), limit, "room in the command ring")
        for number, beat in enumerate(beats):
            resp = (resps or {}).get(number, model.RESP_OKAY)
            self.env.host.write(self.address_of(len(self.stream)), beat, resp)
            self.stream.append((beat, resp))
        self.prod = self.index_of(len(self.stream))
        if doorbell:
            self.ring_doorbell()
        if feed:
            self.feed()
        return len(self.stream) - len(beats)

    def ring_doorbell(self):
        self.env.cmd_prod = self.prod
        self.env.pulse("upd_doorbell")

    def feed(self):
        self.env.add_events(self.model.feed(self.stream))

    def rewrite(self, position, beat, resp=model.RESP_OKAY):
        self.env.host.write(self.address_of(position), beat, resp)
        self.stream[position] = (beat, resp)

    def resume_at(self, index):
        self.model.resume_at(index, len(self.stream))
        self.feed()

    def position_of(self, index):
        for position in range(self.model.position, len(self.stream) + 1):
            if self.index_of(position) == index:
                return position
        raise ValueError(f"index {index} is not posted")

"""Directed cases of om_upd with commands back to back in the decoder: ordering of commits behind posted writes,
fences behind waiting commits, cuts by ring resets and CMD_CONS writes, errors, and a full completion ring."""

import random

import cocotb

import upd_model as model
from test_upd import (GEOMETRY, SEED, check, check_counters, check_fetch_stopped, expect_halt, member_words,
                      random_beat, restart, start_env, write_cons)
from test_upd_rate import all_ready, node_with_commits
from upd_env import CheckError, Software


async def ready_env(dut, seed_offset, cmd_size=8, cpl_size=3):
    env = await start_env(dut, seed_offset, cmd_size=cmd_size, cpl_size=cpl_size)
    all_ready(env)
    sw = Software(env)
    await sw.post(model.fence_command(0x1))
    await env.settle()
    return env


def events_at(sw, position):
    return [event for event in sw.model.events if event.position == position]


def done_channels(env):
    return {(channel, seq) for channel, seq, _ in env.log}


def token_taken(env, event):
    return ("tok", event.seq) in done_channels(env)


async def post_all(env, commands, doorbell=True):
    """A fresh software view at CMD_CONS, with every command posted and one doorbell."""
    sw = Software(env, origin_index=env.cmd_cons)
    positions = [await sw.post(command, doorbell=False) for command in commands]
    if doorbell:
        sw.ring_doorbell()
    return sw, positions


# ---------------------------------------------------------------- ordering

@cocotb.test()
async def test_fence_behind_waiting_commit(dut):
    """Command A posts 64 words at level 7, command B commits a bin record, fence F follows, with level 7 held
    busy: neither B nor F goes into force, and F completes only after B is in force and drained."""
    env = await ready_env(dut, 50)
    rng = random.Random(SEED + 50)
    for tail in ("none", "commits after the fence"):
        env.knobs.land_hold_levels = {7}
        commands = [model.node_command([(7, 1, 0, 64, 0)], [random_beat(rng) for _ in range(64)]),
                    model.record_command(33, 0x1234 << 64),
                    model.fence_command(0xAB00)]
        if tail != "none":
            commands += [model.entry_command(0, 4, model.spt_entry(1, 3, 0, 9, 5, 6)),
                         model.node_command([(2, 1, 7, 1, 1)], [random_beat(rng)])]
        sw, positions = await post_all(env, commands)
        words = {event.seq for event in events_at(sw, positions[0])}
        await env.wait_for(lambda: env.cmd_cons == sw.prod and
                           len([seq for channel, seq, _ in env.log if channel == "mem" and seq in words]) == 64,
                           5000, "A's words and every command")
        await env.cycles(400)
        record = events_at(sw, positions[1])[0]
        fence = events_at(sw, positions[2])[0]
        check(not token_taken(env, record), f"{tail}: B went into force with A's words unlanded")
        check(not token_taken(env, fence), f"{tail}: F's token went before B, which waits for A's words")
        check(not any(channel == "cpl" and seq == fence.seq for channel, seq, _ in env.log),
              f"{tail}: F's completion was written with B not in force")
        env.knobs.land_hold_levels = set()
        await env.settle()
        log = {(channel, seq): cycle for channel, seq, cycle in env.log}
        check(log[("tok", record.seq)] < log[("tok", fence.seq)] < log[("cpl", fence.seq)],
              f"{tail}: B in force at {log[('tok', record.seq)]}, F's token {log[('tok', fence.seq)]}, "
              f"F's completion {log[('cpl', fence.seq)]}")
    check_counters(env)


@cocotb.test()
async def test_commit_behind_full_queue(dut):
    """A node command commits word 40 at level 2 and posts words 100 and 101 at level 3, whose queue takes word
    100 and then stays full: the commit waits for word 101 to be accepted and to land. Then a one-beat commit of
    each kind behind a stalled posted beat of the previous command waits the same way."""
    env = await ready_env(dut, 51)
    rng = random.Random(SEED + 51)
    cases = [("node command's own words",
              [model.node_command([(2, 3, 40, 1, 1), (3, 5, 100, 2, 0)], [random_beat(rng) for _ in range(3)])])]
    for name, command in (
            ("record", model.record_command(17, 0x77 << 64)),
            ("short-prefix entry", model.entry_command(0, 9, model.spt_entry(1, 1, 0, 12, 3, 4))),
            ("VRF default", model.entry_command(1, 9, model.vdef_entry(1, 4))),
            ("reassign", model.reassign_command(5, 2, 1)),
            ("group entry", model.group_command(3, 8, 4)),
            ("ACL root entry", model.acl_root_command(5, 1, model.acl_root_entry(3, 2))),
            ("node commit", model.node_command([(6, 1, 8, 1, 1)], [random_beat(rng)])),
            ("member commit", model.member_command(20, member_words(1, 2), 1)),
            ("ACL word commit", model.acl_words_command(4, 3, [random_beat(rng)], 1))):
        cases.append((f"{name} behind a stalled word",
                      [model.node_command([(3, 5, 100, 2, 0)], [random_beat(rng) for _ in range(2)]), command]))
    for name, commands in cases:
        env.knobs.mem_level_budget = {3: 1}
        sw, positions = await post_all(env, commands + [model.fence_command(0xCC)])
        await env.wait_for(lambda: env.knobs.mem_level_budget[3] == 0, 2000, f"{name}: word 100 accepted")
        await env.cycles(300)
        commits = [event for position in positions for event in events_at(sw, position)
                   if model.token_of(event) is not None and event.kind != "fence"]
        early = [event for event in commits if token_taken(env, event)]
        check(not early, f"{name}: {early} went into force while word 101 waits for its queue")
        env.knobs.mem_level_budget = {}
        await env.settle()
    check_counters(env)


@cocotb.test()
async def test_commit_behind_unlanded_last_word(dut):
    """A node command whose last beat is a posted word, dispatched in the cycle in which the command's commits are
    handed on, at a level whose posted writes do not land while every other level's do: the commits and the fence
    behind them wait for that word, with its queue free and after the queue of the words before it was held full."""
    env = await ready_env(dut, 59)
    rng = random.Random(SEED + 59)
    cases = [("one commit", [(2, 3, 40, 1, 1), (4, 1, 7, 1, 0)], None),
             ("four commits", [(0, 0, 5, 1, 1), (2, 3, 40, 1, 1), (6, 2, 9, 1, 1), (3, 5, 100, 2, 0),
                               (1, 1, 3, 1, 1), (4, 1, 7, 1, 0)], None),
             ("commit behind a full queue", [(2, 3, 40, 1, 1), (3, 5, 100, 6, 0), (4, 1, 7, 1, 0)], 3)]
    for name, targets, full_level in cases:
        env.knobs.land_hold_levels = {4}
        if full_level is not None:
            env.knobs.mem_level_budget = {full_level: 1}
        command = model.node_command(targets, [random_beat(rng) for _ in range(sum(t[3] for t in targets))])
        sw, positions = await post_all(env, [command, model.fence_command(0x5C)])
        events = events_at(sw, positions[0])
        last = [event for event in events if model.is_posted(event)][-1]
        if full_level is not None:
            await env.wait_for(lambda: env.knobs.mem_level_budget[full_level] == 0, 2000,
                               f"{name}: the first word accepted")
            await env.cycles(200)
            env.knobs.mem_level_budget = {}
        await env.wait_for(lambda: ("mem", last.seq) in done_channels(env), 2000, f"{name}: the last word taken")
        await env.cycles(300)
        waiting = [event for position in positions for event in events_at(sw, position)
                   if model.token_of(event) is not None or event.kind == "fence"]
        early = [event for event in waiting if token_taken(env, event)]
        check(not early, f"{name}: {early} went into force while the command's last word has not landed")
        env.knobs.land_hold_levels = set()
        await env.settle()
    check_counters(env)


@cocotb.test()
async def test_flip_behind_posted_writes(dut):
    """A flip behind posted node words whose level is held: its entries may go to the inactive bank, but its
    toggle, and the commits behind it, wait for the words to land."""
    env = await ready_env(dut, 52)
    rng = random.Random(SEED + 52)
    for entries in (1, 6, 32):
        env.knobs.land_hold_levels = {4}
        flip = model.flip_command([(rng.randrange(GEOMETRY.buckets), rng.getrandbits(14), rng.getrandbits(14))
                                   for _ in range(entries)])
        sw, positions = await post_all(env, [
            model.node_command([(4, 2, 10, 16, 0)], [random_beat(rng) for _ in range(16)]),
            flip, model.record_command(40, 0x99 << 64), model.fence_command(0xF11F)])
        await env.wait_for(lambda: env.cmd_cons == sw.prod, 3000, "every command")
        await env.cycles(400)
        for position in positions[1:]:
            for event in events_at(sw, position):
                check(not token_taken(env, event), f"flip of {entries}: {event} went into force before the "
                                                   "posted words landed")
        env.knobs.land_hold_levels = set()
        await env.settle()
    check_counters(env)


@cocotb.test()
async def test_full_completion_ring_in_flight(dut):
    """A full completion ring with fences and commits in flight: commits before the fence that finds four
    completions pending go into force, the fence and everything behind it wait, and all follow in order once
    software consumes."""
    env = await start_env(dut, 53, cmd_size=8, cpl_size=2)
    rng = random.Random(SEED + 53)
    env.knobs.read_latency = (1, 40)
    env.knobs.tok_ready = 0.5
    env.knobs.land_slow = 0.0
    env.auto_consume = False
    commands = []
    for number in range(8):
        commands += [node_with_commits(rng), model.record_command(number, (number + 1) << 80),
                     model.fence_command(0xD0 + number)]
    commands += [node_with_commits(rng), model.group_command(2, 4, 2)]
    sw, positions = await post_all(env, commands)
    waiting = positions[3 * 7 + 2]
    await env.wait_for(lambda: env.completion_writes >= 3 and env.cmd_cons == sw.index_of(waiting), 20000,
                       "three completions written and the eighth fence waiting")
    await env.cycles(800)
    check(env.completion_writes == 3, f"{env.completion_writes} completions written into a ring of four")
    check(env.cmd_cons == sw.index_of(waiting), f"CMD_CONS {env.cmd_cons}, expected the eighth fence")
    fence_seq = events_at(sw, waiting)[0].seq
    done = done_channels(env)
    for event in sw.model.events:
        if event.seq < fence_seq and event.kind != "fence":
            if model.is_posted(event):
                check((event.kind, event.seq) in done, f"{event} before the waiting fence was not written")
            elif event.kind != "error":
                check(("tok", event.seq) in done, f"{event} before the waiting fence is not in force")
        if event.seq >= fence_seq:
            check(not any(seq == event.seq for _, seq in done), f"{event} at or behind the waiting fence was done")
    env.auto_consume = True
    await env.settle()
    cookies = [env.host.read(env.cpl_base + 32 * slot)[0] & 0xFF for slot in range(4)]
    dut._log.info("completion ring after the release: cookies %s", [hex(c) for c in cookies])
    check_counters(env)


# ---------------------------------------------------------------- errors

def bad_commands(rng):
    """(name, beats, resps, code, opcode) of failing commands."""
    member = model.member_command(60, member_words(16, 5))
    rule_bad = model.rule_rows_command(0, 3, [model.rule_row(src_len=40)])
    return [
        ("opcode", [0x0D], None, model.ERR_OPCODE, 0x0D),
        ("reserved", [model.record_command(1, 1 << 80)[0] | (1 << 30)], None, model.ERR_RESERVED, model.OP_RECORD),
        ("node level", model.node_command([(8, 0, 0, 2, 0)], [1, 2]), None, model.ERR_LEVEL, model.OP_NODE),
        ("reassign engine", model.reassign_command(2, 1, 6), None, model.ERR_ENGINE, model.OP_REASSIGN),
        ("rule row", rule_bad, None, model.ERR_RULE, model.OP_RULES),
        ("member third beat", member, {2: model.RESP_SLVERR}, model.ERR_SLVERR, model.OP_MEMBER),
        ("member third payload beat", member, {3: model.RESP_DECERR}, model.ERR_DECERR, model.OP_MEMBER),
        ("fence header fetch", model.fence_command(9), {0: model.RESP_SLVERR}, model.ERR_SLVERR, 0),
    ]


def good_commands(rng):
    return [
        ("node with commits", node_with_commits(rng)),
        ("record", model.record_command(12, 0x55 << 64)),
        ("posted members", model.member_command(100, member_words(9, 1))),
        ("rule rows", model.rule_rows_command(3, 2, [model.rule_row(number=k) for k in range(3)])),
        ("flip", model.flip_command([(k, k, k) for k in range(13)])),
        ("fence", model.fence_command(0xEE)),
        ("ACL words", model.acl_words_command(2, 5, [random_beat(rng) for _ in range(3)])),
    ]


@cocotb.test()
async def test_error_behind_good(dut):
    """A failing command directly behind a good one, with good commands directly behind it in the same burst:
    the good one finishes whole, the failing one writes only what the specification allows (posted member words
    of the beats before a failed one), and nothing behind it is dispatched."""
    env = await ready_env(dut, 54, cmd_size=8)
    rng = random.Random(SEED + 54)
    for bad_name, bad, resps, code, opcode in bad_commands(rng):
        for good_name, good in good_commands(rng):
            name = f"{bad_name} behind {good_name}"
            sw = Software(env, origin_index=env.cmd_cons)
            await sw.post(good, doorbell=False)
            first = await sw.post(bad, resps, doorbell=False)
            for _ in range(3):
                await sw.post(node_with_commits(rng), doorbell=False)
            await sw.post(model.fence_command(0xBAD), doorbell=False)
            sw.ring_doorbell()
            await expect_halt(env, code, opcode, sw.index_of(first))
            check_fetch_stopped(env, sw, first, name)
            behind = [event.seq for event in sw.model.events if event.position > first]
            check(not behind, f"{name}: the model holds events behind the failing command")
            for position in range(first, len(sw.stream)):
                sw.rewrite(position, sw.stream[position][0])
            await write_cons(env, sw.index_of(first + len(bad)))
            await restart(env, sw)
            await env.settle()
            check(not env.halted and env.cmd_cons == sw.prod, f"{name}: the ring did not run on after the skip")
    check_counters(env)


# ---------------------------------------------------------------- cuts

async def quiesce(env, quiet=150, limit=20000):
    """Wait until nothing is written, taken or completed for quiet cycles and no posted write is waiting."""
    last = len(env.log)
    still = 0
    for _ in range(limit):
        await env.cycles(1)
        busy = (any(env.posted) or env.mbr_posted or any(env.aclw_posted) or env.rule_posted or env.drains or
                env.write_responses or env.b_beat is not None)
        if len(env.log) != last or busy:
            last = len(env.log)
            still = 0
        else:
            still += 1
            if still >= quiet:
                return
    env.dump_state()
    raise CheckError(f"the block did not go quiet within {limit} cycles")


def needs(event):
    """Log entries that show an event done: its write on its channel and, for a commit, its token."""
    if event.kind == "fence":
        return [("tok", event.seq)]
    entries = [(event.kind, event.seq)]
    if model.token_of(event) is not None:
        entries.append(("tok", event.seq))
    return entries


def check_prefix(env, sw, name):
    """After a cut: what was done is the commands in ring order up to one, each whole, except that the last may
    have been cut after some of its posted writes, with none of its commits written or in force. A flip is whole
    or not started. Returns the last event done (seq), or None."""
    done = done_channels(env)
    check(not env.flip_entries, f"{name}: flip entries written and the flip not finished")
    events = [event for event in sw.model.events if event.kind != "error"]
    touched = [event for event in events if any(entry in done for entry in needs(event))]
    if not touched:
        return None
    last = max(event.seq for event in touched)
    command = [event for event in events if event.seq == last][0].position
    for event in events:
        if event.position < command:
            check(all(entry in done for entry in needs(event)),
                  f"{name}: {event} of an earlier command is not done, a later one is")
    mine = [event for event in events if event.position == command]
    if all(entry in done for event in mine for entry in needs(event)):
        return last
    commits = [event for event in mine if not model.is_posted(event)]
    started = [event for event in commits if any(entry in done for entry in needs(event))]
    check(not started, f"{name}: {started} of a cut command written or in force")
    check(mine[0].kind in ("mem", "mbr", "aclw", "rule"),
          f"{name}: {mine[0].kind} command done in part, which only a payload of posted writes may be")
    flags = [(event.kind, event.seq) in done for event in mine if model.is_posted(event)]
    check(flags == sorted(flags, reverse=True), f"{name}: the cut command's posted writes are not a prefix")
    return last


async def after_cut(env, sw, name, reset):
    await quiesce(env)
    last = check_prefix(env, sw, name)
    events = [event for event in sw.model.events if event.kind != "error"]
    done = done_channels(env)
    env.dut._log.info("%s: %d of %d events done whole, %d in part", name,
                      sum(all(entry in done for entry in needs(event)) for event in events), len(events),
                      sum(any(entry in done for entry in needs(event)) and
                          not all(entry in done for entry in needs(event)) for event in events))
    env.cut_after(env.seq_base - 1 if last is None else last, strict=False)
    if reset:
        env.expect["cpl"].clear()
        env.cpl_prod = 0
        env.cpl_phase = 1
        env.cpl_cons = 0
    check(env.units_empty(), f"{name}: a unit still holds a commit after the cut")
    return last


async def health(env, name, cookie):
    """A fence after a cut completes as usual."""
    sw = Software(env, origin_index=env.cmd_cons)
    await sw.post(model.fence_command(cookie))
    await env.settle()
    check(not env.halted and env.cmd_cons == sw.prod, f"{name}: the ring did not run after the cut")


async def cut_in_each_cycle(env, rng, name, build, anchor, offsets, how):
    """For each offset, post the commands of build, and cut them that many cycles after the anchor command's
    first beat arrived: by a ring reset, or by clearing RING_EN and writing CMD_CONS to the last command."""
    for offset in offsets:
        label = f"{name}, {how} at {offset}"
        commands = build(rng)
        base = len(env.r_beats)
        sw, positions = await post_all(env, commands)
        await env.wait_for(lambda: len(env.r_beats) > base + positions[anchor], 3000, f"{label}: the anchor beat")
        arrival = env.r_beats[base + positions[anchor]]
        while env.cycle < arrival + offset:
            await env.cycles(1)
        if how == "ring reset":
            env.pulse("upd_ring_reset")
            env.cmd_prod = 0
            await env.wait_for(lambda: not env.reset_done, 10, f"{label}: RING_RESET_DONE to clear")
            await env.wait_for(lambda: env.reset_done, 20000, f"{label}: RING_RESET_DONE")
            await after_cut(env, sw, label, reset=True)
        else:
            env.ring_en = 0
            await env.cycles(1)
            target = sw.index_of(positions[-1])
            env.cons_wdata = target
            env.pulse("upd_cmd_cons_wr")
            await env.wait_for(lambda: env.cmd_cons == target, 100, f"{label}: CMD_CONS to move")
            await after_cut(env, sw, label, reset=False)
            # the last command runs again from the written index
            sw.model.position = positions[-1]
            sw.model.halted = False
            sw.feed()
            env.ring_en = 1
            await env.settle()
        await health(env, label, 0x4EA1 + offset)
    check_counters(env)


ONE_BEAT_CHANNELS = ("rec", "spt", "map", "grp", "root")


def one_beat_commands(rng):
    """One-beat commits of every kind with a fence among them, each written on its channel in the cycle after it
    starts when every unit is ready."""
    commands = []
    for number in range(3):
        commands += [model.record_command(40 + number, (number + 1) << 70),
                     model.entry_command(0, 16 + number, model.spt_entry(1, number, 0, 9, 5, 6)),
                     model.reassign_command(number, 1, 2),
                     model.group_command(8 + number, 4, 2),
                     model.acl_root_command(number, 0, model.acl_root_entry(3, 2))]
        if number == 1:
            commands.append(model.fence_command(0xED6E))
    return commands


def starts(env, sw, positions):
    """Cycle in which each one-beat command's write was seen on its channel, or None."""
    cycles = {(channel, seq): cycle for channel, seq, cycle in env.log}
    found = []
    for position in positions:
        events = [event for event in events_at(sw, position) if event.kind in ONE_BEAT_CHANNELS]
        found.append(cycles.get((events[0].kind, events[0].seq)) if events else None)
    return found


@cocotb.test()
async def test_ring_reset_start_edge(dut):
    """A ring reset in each cycle of a run of one-beat commits and a fence: from the clock edge after the one
    that accepts the write no command starts and no completion enters the queue, so a command that has not
    started by then is dropped and the fence then has no completion."""
    env = await ready_env(dut, 60, cmd_size=6)
    rng = random.Random(SEED + 60)
    for offset in range(0, 24):
        label = f"ring reset at {offset}"
        commands = one_beat_commands(rng)
        base = len(env.r_beats)
        sw, positions = await post_all(env, commands)
        await env.wait_for(lambda: len(env.r_beats) > base, 3000, f"{label}: the first beat")
        arrival = env.r_beats[base]
        while env.cycle < arrival + offset:
            await env.cycles(1)
        env.pulse("upd_ring_reset")
        env.cmd_prod = 0
        await env.wait_for(lambda: not env.reset_done, 10, f"{label}: RING_RESET_DONE to clear")
        # The pulse is driven in cycle seen, as the register's output after the edge that accepts the write, so
        # a command started at the next rising edge, the first at which none may start, shows its write in
        # cycle seen + 1.
        seen = env.pulse_cycles["upd_ring_reset"]
        await env.wait_for(lambda: env.reset_done, 20000, f"{label}: RING_RESET_DONE")
        await after_cut(env, sw, label, reset=True)
        written = starts(env, sw, positions)
        late = [(positions[k], cycle) for k, cycle in enumerate(written) if cycle is not None and cycle > seen]
        check(not late, f"{label}: commands {late} started after the ring reset was seen in cycle {seen}")
        fence = [k for k, command in enumerate(commands) if command[0] & 0xFF == model.OP_FENCE][0]
        completed = any(channel == "cpl" and seq == events_at(sw, positions[fence])[0].seq
                        for channel, seq, _ in env.log)
        before, after = written[fence - 1], written[fence + 1]
        if before is not None and before >= seen:
            check(not completed, f"{label}: the fence, due after the reset, has a completion")
        if after is not None:
            check(completed, f"{label}: the fence before a performed command has no completion")
        await health(env, label, 0x5E00 + offset)
    check_counters(env)


@cocotb.test()
async def test_cons_write_edge(dut):
    """A CMD_CONS write with RING_EN low in each cycle while fetched one-beat commits execute: from the clock edge
    after the one that accepts the write no command starts, a read of CMD_CONS after the write returns the written
    index, and the ring then runs from the written index."""
    env = await ready_env(dut, 61, cmd_size=7)
    rng = random.Random(SEED + 61)
    for offset in range(0, 24):
        label = f"CMD_CONS write at {offset}"
        blocker = model.node_command([(0, 0, 0, 8, 0)], [random_beat(rng) for _ in range(8)])
        commands = [blocker] + one_beat_commands(rng)
        env.knobs.mem_ready = 0.0
        base = len(env.r_beats)
        sw, positions = await post_all(env, commands)
        total = len(sw.stream)
        await env.wait_for(lambda: len(env.r_beats) >= base + total, 3000, f"{label}: every beat fetched")
        env.ring_en = 0
        await env.cycles(2)
        env.knobs.mem_ready = 1.0
        await env.cycles(offset)
        target = sw.index_of(positions[-1])
        env.cons_wdata = target
        env.pulse("upd_cmd_cons_wr")
        await env.cycles(2)
        # Driven in cycle seen, as the register's output after the edge that accepts the write, the index lands
        # at the next rising edge. A read accepted at the edge after that returns the value of cycle seen + 1.
        seen = env.pulse_cycles["upd_cmd_cons_wr"]
        await env.cycles(40)
        shown = [(cycle, cons) for cycle, cons in env.cons_trace if seen < cycle <= seen + 40 and cons != target]
        check(not shown, f"{label}: CMD_CONS read {shown[:3]} after the write of {target} in cycle {seen}")
        await after_cut(env, sw, label, reset=False)
        written = starts(env, sw, positions)
        late = [(positions[k], cycle) for k, cycle in enumerate(written) if cycle is not None and cycle > seen]
        check(not late, f"{label}: commands {late} started after the edge that accepted the write")
        sw.model.position = positions[-1]
        sw.model.halted = False
        sw.feed()
        env.ring_en = 1
        await env.settle()
        await health(env, label, 0x5F00 + offset)
    check_counters(env)


def long_flip(rng):
    entries = [(rng.randrange(GEOMETRY.buckets), rng.getrandbits(14), rng.getrandbits(14))
               for _ in range(model.FLIP_MAX)]
    return [model.flip_command(entries), model.record_command(3, 0x31 << 64), model.fence_command(0xF1)]


def two_commands(rng):
    return [model.node_command([(5, 1, 30, 3, 0), (2, 4, 8, 1, 1), (6, 0, 9, 1, 1)],
                               [random_beat(rng) for _ in range(5)]),
            model.record_command(21, 0x21 << 64),
            model.entry_command(1, 77, model.vdef_entry(1, 5)),
            model.fence_command(0x22)]


def fence_between(rng):
    return [model.record_command(8, 0x8 << 64), model.fence_command(0x36),
            model.entry_command(0, 2, model.spt_entry(1, 0, 0, 7, 1, 2)), model.fence_command(0x37)]


@cocotb.test()
async def test_flip_cut_each_cycle(dut):
    """A ring reset, and a CMD_CONS write, in each cycle of a 32-entry flip: a flip whose bank writes have begun
    finishes with its toggle and copy-back; one not started leaves both banks alone."""
    env = await ready_env(dut, 55, cmd_size=6)
    rng = random.Random(SEED + 55)
    for how in ("ring reset", "CMD_CONS write"):
        await cut_in_each_cycle(env, rng, "32-entry flip", long_flip, 0, range(0, 90), how)


@cocotb.test()
async def test_two_commands_cut_each_cycle(dut):
    """A ring reset, and a CMD_CONS write, in each cycle while a node command with two commits and the one-beat
    commits behind it are in the pipeline."""
    env = await ready_env(dut, 56, cmd_size=6)
    rng = random.Random(SEED + 56)
    for how in ("ring reset", "CMD_CONS write"):
        await cut_in_each_cycle(env, rng, "node command and record", two_commands, 0, range(0, 40), how)


@cocotb.test()
async def test_fence_cut_each_cycle(dut):
    """A ring reset in each cycle around a fence, through its token and its drain: the fence completes or has no
    completion, and no completion waits for a token that never comes."""
    env = await ready_env(dut, 57, cmd_size=6)
    rng = random.Random(SEED + 57)
    await cut_in_each_cycle(env, rng, "fence", fence_between, 1, range(0, 75), "ring reset")


@cocotb.test()
async def test_four_commit_commands_backpressure(dut):
    """Back-to-back node commands of four one-word commit targets each (levels 0, 2, 4 and 6), under each pairing
    of slow intake and a slow memory write channel: every commit is written and goes into force, one group per
    command, and the ring drains."""
    env = await ready_env(dut, 58, cmd_size=8)
    rng = random.Random(SEED + 58)
    # intake takes no token for 1,000 cycles, then every one
    for count in (8, 9, 10, 16):
        commands = [model.node_command([(level, rng.randrange(GEOMETRY.tiles), rng.randrange(GEOMETRY.words), 1, 1)
                                        for level in (0, 2, 4, 6)], [random_beat(rng) for _ in range(4)])
                    for _ in range(count)]
        env.tok_hold = env.cycle + 1000
        sw, positions = await post_all(env, commands + [model.fence_command(0x4B)])
        try:
            await env.settle(limit=20000)
        except CheckError as error:
            raise CheckError(f"{count} commands, intake held for 1,000 cycles: {error}") from None
        dut._log.info("%d commands of four commits in force after intake was held", count)
    for tok_ready in (1.0, 0.5, 0.1):
        for mem_ready in (1.0, 0.5, 0.2):
            env.knobs.tok_ready = tok_ready
            env.knobs.mem_ready = mem_ready
            commands = [model.node_command([(level, rng.randrange(GEOMETRY.tiles), rng.randrange(GEOMETRY.words), 1, 1)
                                            for level in (0, 2, 4, 6)], [random_beat(rng) for _ in range(4)])
                        for _ in range(40)]
            sw, positions = await post_all(env, commands + [model.fence_command(0x4C)])
            try:
                await env.settle(limit=20000)
            except CheckError as error:
                raise CheckError(f"intake ready {tok_ready}, memory ready {mem_ready}: {error}") from None
            dut._log.info("intake ready %.1f, memory ready %.1f: 40 commands of four commits in force", tok_ready,
                          mem_ready)
    check_counters(env)


# ---------------------------------------------------------------- read window

FETCH_BURSTS = 16
FETCH_BEATS = 16
BEAT_BUFFER = 512
WINDOW_LATENCY = 500
# Beats that the decoder may hold past CMD_CONS: eight commands with commits waiting to join a group, of two beats
# each, and the beat it stalls on.
HELD_PAST_CONS = 17


def stalling_stream(kind, rng, beats):
    """Commands of about beats beats that stall the decoder early: posted node words behind a level queue that
    takes nothing, one-commit node commands behind an intake that takes no token, or fences behind a full
    completion ring."""
    commands = []
    total = 0
    while total < beats:
        if kind == "posted queue":
            targets = [(level, rng.randrange(GEOMETRY.tiles), 0, 8, 0) for level in range(model.LEVELS)]
            command = model.node_command(targets, [random_beat(rng) for _ in range(64)])
        elif kind == "commits":
            command = model.node_command([(rng.randrange(model.LEVELS), rng.randrange(GEOMETRY.tiles),
                                           rng.randrange(GEOMETRY.words), 1, 1)], [random_beat(rng)])
        else:
            command = model.fence_command(0xF00 + len(commands))
        commands.append(command)
        total += len(command)
    return commands


@cocotb.test()
async def test_window_behind_stall(dut):
    """At a host latency of 500 cycles, the decoder stalled behind a full posted queue, behind commits that wait
    for their token and behind fences that find four completions pending: the block keeps sixteen bursts in flight
    until the beats waiting in its buffer and those in flight fill 512, never issues a burst without room for every
    beat in flight, and everything runs once the stall ends."""
    env = await start_env(dut, 59, cmd_size=11, cpl_size=2)
    all_ready(env)
    env.knobs.read_latency = (WINDOW_LATENCY, WINDOW_LATENCY)
    sw = Software(env)
    await sw.post(model.fence_command(0x1))
    await env.settle()
    rng = random.Random(SEED + 59)
    for kind in ("posted queue", "commits", "fences"):
        if kind == "posted queue":
            env.knobs.mem_ready = 0.0
        elif kind == "commits":
            env.tok_hold = env.cycle + 100_000
        else:
            env.auto_consume = False
        sw = Software(env, origin_index=env.cmd_cons)
        for command in stalling_stream(kind, rng, 900):
            await sw.post(command, doorbell=False)
        fetched_before = len(env.r_beats)
        sw.ring_doorbell()

        # every cycle: the bursts in flight and the beats fetched, until no burst has been issued for two latencies
        samples = []
        last_ar = env.cycle
        issued = len(env.ar_requests)
        while env.cycle - last_ar < 2 * WINDOW_LATENCY:
            await env.cycles(1)
            if len(env.ar_requests) != issued:
                issued = len(env.ar_requests)
                last_ar = env.cycle
            flight = sum(burst[1] - burst[2] for burst in env.read_bursts)
            samples.append((env.cycle, len(env.read_bursts), flight, len(env.r_beats) - fetched_before))
        full = [number for number, (_, bursts, _, _) in enumerate(samples) if bursts == FETCH_BURSTS]
        check(full, f"{kind}: never {FETCH_BURSTS} bursts in flight")
        most = max(bursts for _, bursts, _, _ in samples)
        check(most <= FETCH_BURSTS, f"{kind}: {most} bursts in flight")
        # while fewer than half the buffer's beats have arrived, the window stays whole: a burst that ends is
        # replaced within two cycles
        thin = [(cycle, bursts, fetched) for cycle, bursts, _, fetched in samples[full[0]:]
                if fetched + FETCH_BURSTS * FETCH_BEATS + FETCH_BEATS <= BEAT_BUFFER and bursts < FETCH_BURSTS - 1]
        check(not thin, f"{kind}: the read window shrank while the buffer had room, (cycle, bursts, beats fetched) "
                        f"{thin[:4]}")
        # the buffer fills to within a burst, and holds no more than it can, the beats before CMD_CONS being taken
        fetched = samples[-1][3]
        taken = (env.cmd_cons - sw.index_of(0)) % sw.ring_beats
        check(BEAT_BUFFER - FETCH_BEATS - 8 <= fetched - taken <= BEAT_BUFFER + HELD_PAST_CONS,
              f"{kind}: {fetched} beats fetched behind the stall, {taken} of them before CMD_CONS, the buffer holds "
              f"{BEAT_BUFFER}")
        env.dut._log.info("%s: %d beats fetched behind the stall, %d before CMD_CONS, %d bursts in flight at most, "
                          "the window whole until %d beats had arrived", kind, fetched, taken, most,
                          max((f for _, b, _, f in samples[full[0]:] if b >= FETCH_BURSTS - 1), default=0))

        # the stall ends and everything runs
        env.knobs.mem_ready = 1.0
        env.tok_hold = 0
        env.auto_consume = True
        await env.settle(limit=100_000)
        check(env.cmd_cons == sw.prod and not env.halted, f"{kind}: CMD_CONS {env.cmd_cons}, expected {sw.prod}")
    check_counters(env)

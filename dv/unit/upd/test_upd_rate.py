"""Decoder rate of om_upd: back-to-back commands of every kind, with the targets ready and under backpressure."""

import os
import random

import cocotb

import upd_model as model
from test_upd import (GEOMETRY, SEED, check, check_counters, random_acl_words, random_beat,
                      random_group, random_member, random_root, random_rules, start_env)
from upd_env import Software

# Cycles from the held fence's start (CMD_CONS leaving it) to the dispatch of the last marker, beyond the cycles of
# the beats between them. The interface specification (section Command rate) gives the decoder's rate but no fill,
# so the fill is measured and reported and checked only when given here.
DECODER_FILL = int(os.environ.get("UPD_DECODER_FILL", "-1"))

# A fence's completion slot is pending from the fence's acceptance until the write response of its completion.
# The mixed streams hold at most four fences in any window of this many beats, which is longer than a fence's
# drain (53 cycles after its token) and its completion write with every target ready.
FENCE_WINDOW = 128

# Channels on which a posted write may go ahead of held commits: the specification orders node words and commit
# targets on their way to the memory (section Command rate), but not member words, ACL words or rule rows.
PASSING_CHANNELS = {"mbr", "aclw", "rule"}

# a flip's bank is free again after its entries, its toggle and its copy-back
FLIP_SPACING = 128
# Beats after a flip that carry no commit and no fence in the mixed stream. The flip's toggle joins a group only
# once its entries are in the inactive bank, and a fence only after its copy-back, so commands with commits behind
# it wait to join, and a ninth would stall the decoder as the specification allows (section Command rate).
FLIP_QUIET = 96
POSTED_KINDS = ("node", "member_posted", "acl_words", "rule_rows")

KINDS = ("node", "node_commits", "node_one_commit", "node_two_commits", "node_four_commits", "node_commit_and_word",
         "node_four_commits_and_words", "node_words_and_commit", "record", "short_prefix", "vrf_default", "reassign",
         "flip", "group", "member_posted", "member_commit", "acl_root", "acl_words", "acl_word_commit", "rule_rows",
         "rule_row_commit")


def all_ready(env):
    """Every target ready in every cycle, posted writes landing in the next cycle, intake taking every token."""
    knobs = env.knobs
    knobs.arready = 1.0
    knobs.read_latency = (1, 1)
    knobs.rvalid = 1.0
    knobs.awready = 1.0
    knobs.wready = 1.0
    knobs.write_latency = (1, 1)
    knobs.tok_ready = 1.0
    for name in ("mem_ready", "map_ready", "rec_ready", "spt_ready", "flip_ready", "grp_ready", "mbr_ready",
                 "acl_root_ready", "acl_word_ready", "acl_rule_ready"):
        setattr(knobs, name, 1.0)
    for name in ("land_delay", "member_land_delay", "acl_land_delay"):
        setattr(knobs, name, (1, 1))
    for name in ("land_slow", "member_land_slow", "acl_land_slow"):
        setattr(knobs, name, 0.0)
    knobs.stage_delay = (0, 0)
    knobs.copy_delay = (0, 0)
    env.consume_delay = (0, 0)
    env.posted_may_pass_commits = PASSING_CHANNELS


def marker(number):
    """A one-word posted node write, whose dispatch marks its beat's place in the pipeline."""
    return model.node_command([(number % model.LEVELS, 0, number % GEOMETRY.words, 1, 0)], [0x5A5A_0000 + number])


def node_posted(rng):
    targets = [(rng.randrange(model.LEVELS), rng.randrange(GEOMETRY.tiles), 0, 0, 0)
               for _ in range(rng.randint(1, 8))]
    targets = [(level, tile, rng.randrange(GEOMETRY.words - 16), rng.randint(1, 16), 0)
               for level, tile, _, _, _ in targets]
    return model.node_command(targets, [random_beat(rng) for _ in range(sum(t[3] for t in targets))])


def node_with_commits(rng):
    levels = rng.sample(range(model.LEVELS), rng.randint(1, model.NODE_COMMITS))
    targets = [(level, rng.randrange(GEOMETRY.tiles), rng.randrange(GEOMETRY.words), 1, 1) for level in levels]
    for _ in range(rng.randint(0, 3)):
        count = rng.randint(1, 4)
        targets.insert(rng.randrange(len(targets) + 1),
                       (rng.randrange(model.LEVELS), rng.randrange(GEOMETRY.tiles),
                        rng.randrange(GEOMETRY.words - count + 1), count, 0))
    return model.node_command(targets, [random_beat(rng) for _ in range(sum(t[3] for t in targets))])


def flip(rng):
    return model.flip_command([(rng.randrange(GEOMETRY.buckets), rng.getrandbits(14), rng.getrandbits(14))
                               for _ in range(rng.randint(1, model.FLIP_MAX))])


# node commands of one fixed shape each: (level, word count, commit flag) of their targets
SHAPES = dict(node_one_commit=[(3, 1, 1)], node_two_commits=[(2, 1, 1), (5, 1, 1)],
              node_four_commits=[(0, 1, 1), (2, 1, 1), (4, 1, 1), (6, 1, 1)],
              node_commit_and_word=[(1, 1, 1), (6, 1, 0)],
              node_four_commits_and_words=[(0, 1, 1), (2, 1, 1), (4, 1, 1), (6, 1, 1), (7, 8, 0)],
              node_words_and_commit=[(5, 6, 0), (3, 1, 1)])


def command_of(kind, rng):
    if kind == "node":
        return node_posted(rng)
    if kind == "node_commits":
        return node_with_commits(rng)
    if kind in SHAPES:
        targets = [(level, rng.randrange(GEOMETRY.tiles), rng.randrange(GEOMETRY.words - count), count, commit)
                   for level, count, commit in SHAPES[kind]]
        return model.node_command(targets, [random_beat(rng) for _ in range(sum(t[3] for t in targets))])
    if kind == "record":
        return model.record_command(rng.randrange(GEOMETRY.records), rng.getrandbits(192) & ~((1 << 33) - 1))
    if kind == "short_prefix":
        return model.entry_command(0, rng.randrange(model.SPT_ENTRIES),
                                   model.spt_entry(rng.randint(0, 1), rng.getrandbits(12), rng.randint(0, 1),
                                                   rng.randint(1, 24), rng.getrandbits(24), rng.getrandbits(20)))
    if kind == "vrf_default":
        return model.entry_command(1, rng.randrange(model.VDEF_ENTRIES),
                                   model.vdef_entry(rng.randint(0, 1), rng.getrandbits(20)))
    if kind == "reassign":
        return model.reassign_command(rng.randrange(model.LEVELS), rng.randrange(GEOMETRY.tiles),
                                      rng.randrange(model.ENGINES))
    if kind == "flip":
        return flip(rng)
    if kind == "fence":
        return model.fence_command(rng.getrandbits(64))
    if kind == "group":
        return random_group(rng, GEOMETRY)
    if kind == "member_posted":
        return random_member(rng, GEOMETRY, commit=False)
    if kind == "member_commit":
        return random_member(rng, GEOMETRY, commit=True)
    if kind == "acl_root":
        return random_root(rng)
    if kind == "acl_words":
        return random_acl_words(rng, GEOMETRY, commit=False)
    if kind == "acl_word_commit":
        return random_acl_words(rng, GEOMETRY, commit=True)
    if kind == "rule_rows":
        return random_rules(rng, GEOMETRY, commit=False)
    if kind == "rule_row_commit":
        return random_rules(rng, GEOMETRY, commit=True)
    raise ValueError(kind)


def kind_stream(kind, rng, beats):
    """Commands of one kind, back to back, of about beats beats. Flips are spaced by posted node words, because a
    flip may wait for its bank (interface specification, section Updates)."""
    commands = []
    total = 0
    while total < beats:
        command = command_of(kind, rng)
        if kind == "flip" and commands:
            pad = []
            while sum(len(c) for c in pad) < FLIP_SPACING:
                pad.append(node_posted(rng))
            commands += pad
            total += sum(len(c) for c in pad)
        commands.append(command)
        total += len(command)
    return commands


MIX_WEIGHTS = dict(node=6, node_commits=3, record=2, short_prefix=1, vrf_default=1, reassign=1, flip=1, fence=2,
                   group=2, member_posted=1, member_commit=1, acl_root=1, acl_words=1, acl_word_commit=1,
                   rule_rows=1, rule_row_commit=1)


def mix_stream(rng, beats, lead=FENCE_WINDOW):
    """A random mix of every kind with at most four fences in any FENCE_WINDOW beats, flips FLIP_SPACING beats
    apart and only posted writes in the FLIP_QUIET beats after a flip. The first lead beats hold no fence, because
    the completions of the hold are still pending then."""
    kinds = list(MIX_WEIGHTS)
    weights = [MIX_WEIGHTS[kind] for kind in kinds]
    commands = []
    fences = []
    flips = []
    total = 0
    while total < beats:
        kind = rng.choices(kinds, weights)[0]
        if kind == "fence" and (total < lead or len([f for f in fences if f > total - FENCE_WINDOW]) >= 4):
            continue
        if kind == "flip" and flips and flips[-1] > total - FLIP_SPACING:
            continue
        if kind not in POSTED_KINDS and flips and flips[-1] > total - FLIP_QUIET:
            continue
        command = command_of(kind, rng)
        if kind == "fence":
            fences.append(total)
        if kind == "flip":
            flips.append(total)
        commands.append(command)
        total += len(command)
    return commands


def beat_costs(command):
    """Decoder cycles of each beat of a command (interface specification, section Command rate): one for the
    header and for each payload beat, except that a payload beat of k member words takes k cycles."""
    header = command[0]
    costs = [1] * len(command)
    if header & 0xFF == model.OP_MEMBER:
        words = model.field(header, 32, 9) + 1
        for beat in range(1, len(command)):
            costs[beat] = min(model.MEMBER_PER_BEAT, words - model.MEMBER_PER_BEAT * (beat - 1))
    return costs


def event_cycle(env, seq, channel="mem"):
    for name, number, cycle in env.log:
        if name == channel and number == seq:
            return cycle
    return None


class Measure:
    """Positions and events of one measured stream: the hold fence, the start and end markers."""

    def __init__(self, name, sw, hold, start, end, beats):
        self.name = name
        self.sw = sw
        self.hold = hold
        self.start = start
        self.end = end
        self.beats = beats


async def hold_completions(env, sw, rng):
    """Fill the completion ring and the queue of four pending completions, then post a fence that must wait. The
    commands posted behind it are fetched while it waits. Returns the waiting fence's position."""
    env.auto_consume = False
    env.cpl_cons = env.dut_cpl_prod
    for number in range((1 << env.cpl_size) - 1 + 4):
        await sw.post(model.fence_command(0xF0_0000 + number))
    await env.wait_for(lambda: (env.dut_cpl_prod + 1) % (1 << env.cpl_size) == env.cpl_cons, 5000,
                       "a full completion ring")
    return await sw.post(model.fence_command(0xF1_0000), doorbell=False)


async def measure_stream(env, name, commands, rng, hold=True):
    """Post commands between two markers behind a held fence, let the beat FIFO fill, release, and return the
    cycles between the markers' dispatches against the beats between them."""
    sw = Software(env, origin_index=env.cmd_cons)
    hold_position = await hold_completions(env, sw, rng) if hold else None
    costs = [1] * len(sw.stream)
    start = await sw.post(marker(1), doorbell=False)
    costs += beat_costs(marker(1))
    for command in commands:
        await sw.post(command, doorbell=False)
        costs += beat_costs(command)
    # Node words behind a command with k commit targets may reach the memory up to k - 1 cycles after their beats
    # (section Command rate), so beats without node words let the memory catch up before the last marker.
    for number in range(2):
        pad = model.acl_words_command(0, number, [0xACE0 + number])
        await sw.post(pad, doorbell=False)
        costs += beat_costs(pad)
    end = await sw.post(marker(2), doorbell=False)
    costs += beat_costs(marker(2))
    beats_before = len(env.r_beats)
    sw.ring_doorbell()
    total = len(sw.stream) - (hold_position if hold else start)
    # wait for the fetch to stop (the FIFO holds the stream or is full)
    last = -1
    while True:
        await env.cycles(64)
        if len(env.r_beats) == last:
            break
        last = len(env.r_beats)
    fetched = len(env.r_beats) - beats_before
    release = env.cycle
    env.auto_consume = True
    env.dut._log.info("%s: %d beats behind the hold, %d fetched before the release", name, total, fetched)
    await env.settle(limit=200000)
    start_seq = [e.seq for e in sw.model.events if e.position == start and e.kind == "mem"][0]
    end_seq = [e.seq for e in sw.model.events if e.position == end and e.kind == "mem"][0]
    t_start = event_cycle(env, start_seq)
    t_end = event_cycle(env, end_seq)
    distance = end - start
    first_late(env, sw, costs, start, t_start, name)
    tokens = sorted({cycle for channel, _, cycle in env.log if channel == "tok" and t_start <= cycle <= t_end})
    gaps = [later - earlier for earlier, later in zip(tokens, tokens[1:])]
    channels = {}
    for channel, _, cycle in env.log:
        if channel not in ("tok", "cpl") and t_start <= cycle <= t_end:
            channels.setdefault(channel, []).append(cycle)
    for channel, cycles in sorted(channels.items()):
        spacing = sorted(later - earlier for earlier, later in zip(cycles, cycles[1:]))
        env.dut._log.info("%s: %s writes %d between the markers, spacing least %s median %s", name, channel,
                          len(cycles), spacing[0] if spacing else None,
                          spacing[len(spacing) // 2] if spacing else None)
    result = dict(name=name, beats=distance, cycles=t_end - t_start, fetched=fetched, release=release,
                  expected=sum(costs[start + 2:end + 2]), tokens=len(tokens),
                  token_gap=min(gaps) if gaps else None)
    if hold:
        index = sw.index_of(hold_position)
        moved = [cycle for cycle, cons in env.cons_trace if cycle > release and cons != index]
        result["started"] = moved[0] if moved else None
        result["from_hold"] = t_end - moved[0] if moved else None
        result["hold_beats"] = end + 1 - hold_position
        result["hold_expected"] = sum(costs[hold_position + 1:end + 2])
    check(not env.halted, f"{name}: the ring halted on good commands")
    check(env.cmd_cons == sw.prod, f"{name}: CMD_CONS {env.cmd_cons}, expected {sw.prod}")
    return result


def first_late(env, sw, costs, start, t_start, name):
    """Log the first posted node word dispatched later than one cycle per specified beat cost after the start
    marker, with the writes and tokens of the cycles before it."""
    when = {(channel, seq): cycle for channel, seq, cycle in env.log}
    for position in sw.model.command_positions:
        header = sw.stream[position][0]
        if position <= start or header & 0xFF != model.OP_NODE:
            continue
        posted = iter(sorted(event.seq for event in sw.model.events
                             if event.position == position and event.kind == "mem" and not event.commit))
        beat = position + 1
        for target in model.node_targets(header)[:model.field(header, 8, 4)]:
            for _ in range(target.count):
                if not target.commit:
                    seq = next(posted)
                    expected = t_start + sum(costs[start + 2:beat + 1])
                    actual = when.get(("mem", seq))
                    if actual is not None and actual > expected:
                        recent = [entry for entry in env.log if expected - 8 <= entry[2] <= actual]
                        env.dut._log.info("%s: the word of beat %d (command at %d) went at cycle %d, %d cycles late; "
                                          "writes and tokens before it: %s", name, beat, position, actual,
                                          actual - expected, recent)
                        return
                beat += 1


def report(env, result):
    line = (f"{result['name']}: {result['beats']} beats between the markers in {result['cycles']} cycles, "
            f"{result['expected']} specified ({result['beats'] / max(1, result['cycles']):.3f} beats per cycle), "
            f"{result['fetched']} beats fetched before the release, {result['tokens']} tokens between the markers "
            f"at least {result['token_gap']} cycles apart")
    if result.get("started") is not None:
        line += (f"; {result['from_hold']} cycles from the held fence's start to the last marker's dispatch for "
                 f"{result['hold_beats']} beats of {result['hold_expected']} specified cycles, fill "
                 f"{result['from_hold'] - result['hold_expected']}")
    env.dut._log.info("%s", line)
    return line


def rate_failures(result):
    """The checks of one beat per cycle: the cycles between the markers equal the specified cycles of the beats
    between them, and, where the decoder's fill is given, the cycles from the held fence equal the beats' cycles
    plus the fill."""
    failures = []
    if result["cycles"] != result["expected"]:
        failures.append(f"{result['name']}: {result['cycles']} cycles for {result['beats']} beats of "
                        f"{result['expected']} specified cycles")
    if DECODER_FILL >= 0 and result.get("from_hold") is not None:
        expected = result["hold_expected"] + DECODER_FILL
        if result["from_hold"] != expected:
            failures.append(f"{result['name']}: {result['from_hold']} cycles from the held fence, expected "
                            f"{result['hold_expected']} plus the fill of {DECODER_FILL}")
    return failures


async def rate_env(dut, seed_offset):
    env = await start_env(dut, seed_offset, cmd_size=10, cpl_size=2)
    all_ready(env)
    sw = Software(env)
    await sw.post(model.fence_command(0x1))
    await env.settle()
    return env


@cocotb.test()
async def test_rate_each_kind(dut):
    """Back-to-back commands of each kind with every target ready: one beat per cycle."""
    env = await rate_env(dut, 40)
    rng = random.Random(SEED + 40)
    failures = []
    for kind in KINDS:
        commands = kind_stream(kind, rng, 200 if kind != "flip" else 400)
        result = await measure_stream(env, kind, commands, rng)
        report(env, result)
        failures += rate_failures(result)
    check_counters(env)
    check(not failures, "; ".join(failures))


@cocotb.test()
async def test_rate_mix(dut):
    """A random mix of every kind with at most four fences per drain time, every target ready: one beat per
    cycle."""
    env = await rate_env(dut, 41)
    rng = random.Random(SEED + 41)
    failures = []
    for run in range(3):
        result = await measure_stream(env, f"mix {run}", mix_stream(rng, 420), rng)
        report(env, result)
        failures += rate_failures(result)
    check_counters(env)
    check(not failures, "; ".join(failures))


@cocotb.test()
async def test_rate_fences(dut):
    """Back-to-back fences with every target ready: a fence that finds four completions pending waits for the
    write response of the oldest, and for nothing else."""
    env = await start_env(dut, 42, cmd_size=10, cpl_size=5)
    all_ready(env)
    sw = Software(env)
    await sw.post(model.fence_command(0x1))
    await env.settle()
    b_before = len(env.b_handshakes)
    sw = Software(env, origin_index=env.cmd_cons)
    positions = []
    for number in range(24):
        positions.append(await sw.post(model.fence_command(0xFE_0000 + number), doorbell=False))
    sw.ring_doorbell()
    await env.settle()
    fences = [[e for e in sw.model.events if e.position == p][0] for p in positions]
    tokens = [event_cycle(env, f.seq, "tok") for f in fences]
    written = [event_cycle(env, f.seq, "cpl") for f in fences]
    responses = [cycle for cycle, _ in env.b_handshakes[b_before:]]
    check(len(responses) == len(fences), f"{len(responses)} write responses for {len(fences)} fences")
    waits = []
    for number in range(4, len(fences)):
        freed = responses[number - 4]
        waits.append(tokens[number] - freed)
        check(tokens[number] > freed,
              f"fence {number} went into force at cycle {tokens[number]}, before the completion of fence "
              f"{number - 4} had its response at {freed}, with four completions pending")
        # while it waits it has not started, so CMD_CONS points at it
        index = sw.index_of(positions[number])
        if tokens[number - 1] + 1 < freed:
            seen = [cons for cycle, cons in env.cons_trace if cycle == freed]
            check(seen == [index], f"CMD_CONS {seen} at cycle {freed} while fence {number} waits, expected {index}")
    dut._log.info("fence tokens %s", tokens)
    dut._log.info("completions written %s, responses %s", written, responses)
    dut._log.info("cycles from the oldest completion's response to the waiting fence's token: %s", waits)
    check(max(waits) == min(waits), f"a waiting fence went into force {min(waits)} to {max(waits)} cycles after "
                                    "its slot was freed, where the wait is for the slot alone")
    check_counters(env)


@cocotb.test()
async def test_rate_backpressure(dut):
    """The same streams with random target backpressure, landing delays and host latencies: every write lands
    once, in order per target, and commits and completions follow the specification."""
    env = await start_env(dut, 43, cmd_size=10, cpl_size=3)
    env.posted_may_pass_commits = PASSING_CHANNELS
    rng = random.Random(SEED + 43)
    # a diagnostic switch: the named kinds are left out to see the rest, and the test then fails as incomplete
    skip = [kind for kind in os.environ.get("UPD_RATE_SKIP", "").split(",") if kind]
    for run, kind in enumerate(KINDS + ("fence", "mix", "mix", "mix")):
        if kind in skip:
            dut._log.warning("backpressure run %d (%s) left out by UPD_RATE_SKIP", run, kind)
            continue
        knobs = env.knobs
        knobs.read_latency = rng.choice(((1, 4), (1, 40), (1, 500)))
        knobs.tok_ready = rng.choice((0.1, 0.5, 0.9))
        knobs.mem_ready = rng.choice((0.2, 0.6, 0.9))
        for name in ("map_ready", "rec_ready", "spt_ready", "flip_ready", "grp_ready", "mbr_ready",
                     "acl_root_ready", "acl_word_ready", "acl_rule_ready"):
            setattr(knobs, name, rng.choice((0.2, 0.5, 0.9)))
        knobs.land_slow = rng.choice((0.0, 0.05, 0.2))
        env.consume_delay = rng.choice(((0, 0), (0, 30), (0, 200)))
        if kind == "mix":
            commands = mix_stream(rng, 420, lead=0)
        elif kind == "fence":
            commands = [model.fence_command(0xFB_0000 + number) for number in range(12)]
        else:
            commands = kind_stream(kind, rng, 150)
        sw = Software(env, origin_index=env.cmd_cons)
        posted_before = (env.counts["posted"], env.counts["member_posted"], env.counts["acl_posted"])
        for command in commands:
            await sw.post(command, doorbell=False)
        sw.ring_doorbell()
        await env.settle(limit=400000)
        check(not env.halted, f"{kind}: the ring halted on good commands")
        check(env.cmd_cons == sw.prod, f"{kind}: CMD_CONS {env.cmd_cons}, expected {sw.prod}")
        posted = [event for event in sw.model.events if model.is_posted(event)]
        moved = (env.counts["posted"] - posted_before[0], env.counts["member_posted"] - posted_before[1],
                 env.counts["acl_posted"] - posted_before[2])
        check(sum(moved) == len(posted), f"{kind}: {moved} posted writes taken for {len(posted)} posted")
        check(not env.unlanded, f"{kind}: posted writes {sorted(env.unlanded)[:4]} never landed")
        dut._log.info("backpressure run %d (%s): %d commands, %d beats, %d posted writes", run, kind, len(commands),
                      len(sw.stream), len(posted))
    check(env.counts["member_landed"] == env.counts["member_posted"] and
          env.counts["acl_landed"] == env.counts["acl_posted"], "posted member or ACL writes not landed")
    check_counters(env)
    check(not skip, f"runs of {skip} were left out")

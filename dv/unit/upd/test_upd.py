"""Unit tests of om_upd: command ring fetch, checks, commit tokens, fences, completions, ECMP and ACL writes."""

import os
import random

import cocotb

import upd_model as model
from upd_env import CheckError, Software, UpdEnv

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
GEOMETRY = {"pnr": model.PNR_GEOMETRY, "full": model.FULL_GEOMETRY}.get(os.environ.get("UPD_GEOMETRY"),
                                                                         model.SIM_GEOMETRY)


def check(condition, message):
    if not condition:
        raise CheckError(message)


def random_beat(rng):
    return rng.getrandbits(256)


def random_group(rng, geometry):
    size = rng.choice((0, 1, 2, 3, rng.randint(1, model.GROUP_SIZE_MAX), model.GROUP_SIZE_MAX))
    size = min(size, geometry.slots)
    base = 2 * rng.randrange((geometry.slots - size) // 2 + 1)
    return model.group_command(rng.randrange(geometry.groups), base, size)


def random_member(rng, geometry, commit=None):
    """A member write of up to 32 beats, which fits the smallest command ring of the tests twice."""
    commit = rng.random() < 0.3 if commit is None else commit
    count = 1 if commit else rng.choice((1, 2, 3, 4, 5, rng.randint(1, 40), rng.randint(1, 124)))
    count = min(count, geometry.member_words)
    first = rng.randrange(geometry.member_words - count + 1)
    words = [model.member_word(rng.getrandbits(20), rng.getrandbits(20), rng.getrandbits(24))
             for _ in range(count)]
    return model.member_command(first, words, 1 if commit else 0)


# A halted ring of 64 beats must hold every command posted behind the halt, so some tests leave out the
# member writes, which can be 32 beats long.
WITHOUT_ECMP = (6, 2, 2, 1, 1, 1)


def random_rule_row(rng):
    """A row that passes the row checks: invalid with any fields, or a rule of either family."""
    if rng.random() < 0.2:
        return model.rule_row(kind=0, family=rng.getrandbits(1), src_len=rng.getrandbits(8),
                              dst_len=rng.getrandbits(8), any_proto=rng.getrandbits(1), proto=rng.getrandbits(8),
                              number=rng.getrandbits(16), sport=(rng.getrandbits(16), rng.getrandbits(16)),
                              dport=(rng.getrandbits(16), rng.getrandbits(16)), src=rng.getrandbits(128),
                              dst=rng.getrandbits(128))
    family = rng.getrandbits(1)
    longest = model.RULE_LEN_MAX[family]
    sport = sorted((rng.getrandbits(16), rng.getrandbits(16)))
    dport = sorted((rng.getrandbits(16), rng.getrandbits(16)))
    return model.rule_row(family=family, src_len=rng.randint(0, longest), dst_len=rng.randint(0, longest),
                          any_proto=rng.getrandbits(1), proto=rng.getrandbits(8), number=rng.getrandbits(16),
                          sport=tuple(sport), dport=tuple(dport), src=rng.getrandbits(128), dst=rng.getrandbits(128))


def random_root(rng):
    entry = model.acl_root_entry(rng.getrandbits(14), rng.randrange(8), rng.getrandbits(1), rng.getrandbits(16))
    return model.acl_root_command(rng.randrange(64), rng.getrandbits(1), entry)


def random_acl_words(rng, geometry, commit=None):
    """A write of up to 24 ACL words, which fits the smallest command ring of the tests twice."""
    commit = rng.random() < 0.3 if commit is None else commit
    count = 1 if commit else rng.choice((1, 2, 3, rng.randint(1, 24)))
    first = rng.randrange(geometry.acl_words - count + 1)
    return model.acl_words_command(rng.randrange(model.ACL_LEVELS), first,
                                   [random_beat(rng) for _ in range(count)], 1 if commit else 0)


def random_rules(rng, geometry, commit=None):
    """A write of up to 16 rule rows (24 payload beats)."""
    commit = rng.random() < 0.3 if commit is None else commit
    count = 1 if commit else rng.choice((1, 2, 3, rng.randint(1, 16)))
    address = rng.randrange(geometry.rules - count + 1)
    beats = model.rule_rows_command(address % model.ACL_BANKS, address // model.ACL_BANKS,
                                    [random_rule_row(rng) for _ in range(count)], 1 if commit else 0)
    if count % 2:
        # the high half of the last beat of an odd count is ignored
        beats[-1] |= rng.getrandbits(128) << 128
    return beats


ACL_KINDS = (0, 0, 0, 0, 0, 1, 0, 0, 2, 4, 4)


def random_command(rng, geometry, weights=(6, 2, 2, 1, 1, 1, 2, 2)):
    weights = tuple(weights) + (0,) * (11 - len(weights))
    kind = rng.choices(("node", "record", "entry", "reassign", "flip", "fence", "group", "member", "root",
                        "aclw", "rules"), weights)[0]
    if kind == "root":
        return random_root(rng)
    if kind == "aclw":
        return random_acl_words(rng, geometry)
    if kind == "rules":
        return random_rules(rng, geometry)
    if kind == "group":
        return random_group(rng, geometry)
    if kind == "member":
        return random_member(rng, geometry)
    if kind == "node":
        targets = []
        commit_levels = set()
        for _ in range(rng.randint(1, 4)):
            level = rng.randrange(model.LEVELS)
            commit = 1 if rng.random() < 0.25 and level not in commit_levels else 0
            if commit:
                commit_levels.add(level)
            count = 1 if commit else rng.randint(1, 8)
            targets.append((level, rng.randrange(geometry.tiles),
                            rng.randrange(geometry.words - count + 1), count, commit))
        data = [random_beat(rng) for _ in range(sum(t[3] for t in targets))]
        return model.node_command(targets, data)
    if kind == "record":
        return model.record_command(rng.randrange(geometry.records), rng.getrandbits(192) & ~((1 << 33) - 1))
    if kind == "entry":
        if rng.random() < 0.5:
            data = model.spt_entry(rng.randint(0, 1), rng.getrandbits(12), rng.randint(0, 1),
                                   rng.randint(1, 24), rng.getrandbits(24), rng.getrandbits(20))
            return model.entry_command(0, rng.randrange(model.SPT_ENTRIES), data)
        data = model.vdef_entry(rng.randint(0, 1), rng.getrandbits(20))
        return model.entry_command(1, rng.randrange(model.VDEF_ENTRIES), data)
    if kind == "reassign":
        return model.reassign_command(rng.randrange(model.LEVELS), rng.randrange(geometry.tiles),
                                      rng.randrange(model.ENGINES))
    if kind == "flip":
        entries = [(rng.randrange(geometry.buckets), rng.getrandbits(14), rng.getrandbits(14))
                   for _ in range(rng.randint(1, model.FLIP_MAX))]
        return model.flip_command(entries)
    return model.fence_command(rng.getrandbits(64))


async def post_random(sw, rng, count):
    for _ in range(count):
        await sw.post(random_command(rng, GEOMETRY))


def check_counters(env):
    check(env.counts["cpl_event"] == env.counts["b_okay"],
          f"{env.counts['cpl_event']} completion events for {env.counts['b_okay']} records posted")
    check(env.dut_cpl_prod == env.cpl_prod, f"CPL_PROD {env.dut_cpl_prod}, expected {env.cpl_prod}")


async def start_env(dut, seed_offset, **kwargs):
    env = UpdEnv(dut, SEED * 1000 + seed_offset, geometry=GEOMETRY, **kwargs)
    await env.start()
    env.init_done = 1
    await env.cycles(2)
    return env


async def expect_halt(env, code, opcode, index, limit=20000):
    await env.wait_for(lambda: env.halted, limit, f"a halt with code {code}")
    check(env.halt_code == code and env.halt_opcode == opcode,
          f"halt code {env.halt_code} opcode {env.halt_opcode}, expected {code} and {opcode}")
    check(env.cmd_cons == index, f"CMD_CONS {env.cmd_cons} at the halt, expected {index}")
    await env.wait_for(lambda: env.expect_empty() and env.units_empty(), limit,
                       "the writes before the failing command")
    await env.wait_for(lambda: env.idle, 400, "upd_idle while halted")


async def write_cons(env, index):
    env.cons_wdata = index
    env.pulse("upd_cmd_cons_wr")
    await env.wait_for(lambda: env.cmd_cons == index, 100, f"CMD_CONS to become {index}")


async def restart(env, sw):
    sw.resume_at(env.cmd_cons)
    env.pulse("upd_restart")
    await env.wait_for(lambda: not env.halted, 50, "the restart to clear the halt")


async def ring_reset(env, between=None):
    """Pulse the ring reset and wait for RING_RESET_DONE to fall and rise; between runs once it has fallen."""
    env.pulse("upd_ring_reset")
    env.cmd_prod = 0
    await env.wait_for(lambda: not env.reset_done, 10, "RING_RESET_DONE to clear")
    if between:
        between()
    await env.wait_for(lambda: env.reset_done, 20000, "RING_RESET_DONE")


def follow_reset(env):
    """Software's side of a finished ring reset: the commands cut and the completion ring at its start."""
    env.cut_at_reset()
    env.cpl_prod = 0
    env.cpl_phase = 1
    env.cpl_cons = 0


def check_consumed(env, sw):
    check(env.cmd_cons == sw.prod, f"CMD_CONS {env.cmd_cons}, expected {sw.prod}")
    check_counters(env)


def error_token_cycle(env, sw, position):
    """Cycle in which the token that carries the error of the command at position was taken, or None."""
    errors = [event.seq for event in sw.model.events if event.kind == "error" and event.position == position]
    check(errors, f"the model holds no error for the command at position {position}")
    for channel, seq, cycle in reversed(env.log):
        if channel == "tok" and seq == errors[-1]:
            return cycle
    return None


async def post_behind_error(env, sw, rng, position, weights=(6, 2, 2, 1, 1, 1, 2, 2), commands=16):
    """Once the error of the command at position has been acted on, fill the ring behind it.

    A fetcher that had not stopped would read these commands before the halt.
    """
    await env.wait_for(lambda: error_token_cycle(env, sw, position) is not None, 20000, "the error's token")
    posted = 0
    while posted < commands and sw.space():
        command = random_command(rng, GEOMETRY, weights)
        if len(command) > sw.space():
            command = model.fence_command(0xBE00 + posted)
        await sw.post(command)
        posted += 1
    check(posted, "no room in the command ring behind the failing command")


def check_fetch_stopped(env, sw, position, name):
    """No AR request is raised after the error of the command at position was acted on, up to the restart.

    The bound is the handshake of the token that carries the error: a request first seen in a later cycle
    fails. The error joins a group only once it has been acted on, and on an error the block stops
    fetching before the error completion joins a group. A request raised up to that cycle may be accepted
    later, because ARVALID holds until the handshake. The error completion's write address comes at least
    53 cycles after the token, so no request follows it either.
    """
    taken = error_token_cycle(env, sw, position)
    check(taken is not None, f"{name}: the error's token was never taken")
    late = [request for request in env.ar_requests if request.raised > taken]
    if env.ar_raised is not None and env.ar_raised > taken:
        late.append(f"a request raised at {env.ar_raised} and not accepted")
    check(not late, f"{name}: read requests after the error token at cycle {taken}: {late[:4]}")


@cocotb.test()
async def test_stream(dut):
    """Random commands over a small ring that wraps many times, with slow and busy units."""
    env = await start_env(dut, 1, cmd_size=6, cpl_size=3)
    rng = random.Random(SEED)
    sw = Software(env)
    for number in range(220):
        if number % 40 == 20:
            env.tok_hold = env.cycle + rng.choice((0, 300, 1500))
            env.knobs.tok_ready = rng.choice((0.05, 0.5, 1.0))
            env.knobs.mem_ready = rng.choice((0.2, 0.8, 1.0))
            env.knobs.read_latency = rng.choice(((1, 20), (1, 500), (400, 500)))
        await sw.post(random_command(rng, GEOMETRY))
    # intake stalls while commits pile up behind a full token queue
    env.knobs.mem_ready = 1.0
    env.tok_hold = env.cycle + 3000
    for number in range(24):
        targets = [(rng.randrange(model.LEVELS), rng.randrange(GEOMETRY.tiles), number, 1, 1)]
        await sw.post(model.node_command(targets, [random_beat(rng)]))
        await sw.post(random_command(rng, GEOMETRY, weights=(0, 1, 1, 1, 1, 0)))
    await sw.post(model.fence_command(0x0123_4567_89AB_CDEF))
    await env.settle()
    check(not env.halted, "the ring halted on good commands")
    check(env.cmd_cons == sw.prod, f"CMD_CONS {env.cmd_cons}, expected {sw.prod}")
    check(env.counts["command"] == sw.model.commands,
          f"{env.counts['command']} command strobes for {sw.model.commands} commands")
    check(sw.model.commands > (1 << env.cmd_size) // 8, "the ring did not wrap")
    check_counters(env)

    # a target one past the last level halts the ring
    beats = [model.node_header([(model.LEVELS, 0, 0, 1, 0)]), 1]
    first = await sw.post(beats)
    await expect_halt(env, model.ERR_LEVEL, 1, sw.index_of(first))
    await write_cons(env, sw.index_of(first + len(beats)))
    await restart(env, sw)
    await sw.post(model.fence_command(3))
    await env.settle()
    check(not env.halted, "the ring halted after skipping the bad level")
    check(env.cmd_cons == sw.prod, f"CMD_CONS {env.cmd_cons}, expected {sw.prod}")


def malformed_cases(geometry):
    """(name, beats, code, opcode) of commands that must halt the ring."""
    node_ok = (1, 1, 3, 1, 0)
    node = model.node_header
    target_base = model.TARGET_BASE
    cases = [
        ("opcode 0", [0], model.ERR_OPCODE, 0x00),
        ("opcode 12", [0x0C], model.ERR_OPCODE, 0x0C),
        ("opcode ff with reserved bits", [0xFF | (1 << 200)], model.ERR_OPCODE, 0xFF),
        ("node header reserved", [node([node_ok]) | (1 << 12), 5], model.ERR_RESERVED, 1),
        ("node unused target", [node([node_ok, node_ok]) | (1 << (target_base + 29 * 5 + 8)), 1, 2],
         model.ERR_RESERVED, 1),
        ("node count 0 with a target set", [(node([node_ok]) & ~(0xF << 8))], model.ERR_RESERVED, 1),
        ("node count 0", [model.OP_NODE], model.ERR_COUNT, 1),
        ("node count 9", [(node([node_ok] * 8) & ~(0xF << 8)) | (9 << 8)], model.ERR_COUNT, 1),
        ("node level 8", [node([node_ok, (8, 0, 0, 1, 0)]), 1, 2], model.ERR_LEVEL, 1),
        ("node level 15 and word past the tile", [node([(15, 0, geometry.words - 1, 2, 0)]), 1, 2],
         model.ERR_LEVEL, 1),
        ("node word past the tile", [node([(0, 0, geometry.words - 6, 7, 0)])] + [0] * 7,
         model.ERR_WORD, 1),
        ("node word out of range", [node([(0, 0, 1023, 1, 0)]), 0], model.ERR_WORD, 1),
        ("node word past the tile and a bad commit", [node([(0, 0, geometry.words - 1, 2, 1)]), 1, 2],
         model.ERR_WORD, 1),
        ("node commit of two words", [node([node_ok, (2, 1, 4, 2, 1)]), 1, 2, 3], model.ERR_COUNT, 1),
        ("node of five commits", [node([(k, 0, k, 1, 1) for k in range(5)])] + [0] * 5,
         model.ERR_COUNT, 1),
        ("node two commits to one word", [node([(3, 1, 7, 1, 1), (3, 1, 7, 1, 1)]), 1, 2], model.ERR_COUNT, 1),
        ("node two commits at one level", [node([(4, 0, 7, 1, 1), node_ok, (4, 1, 2, 1, 1)]), 1, 2, 3],
         model.ERR_COUNT, 1),
        ("node two commits at one level and a word", [node([(0, 0, 1, 1, 1), (0, 1, 1023, 1, 1)]), 1, 2],
         model.ERR_COUNT, 1),
        ("node of five commits and a level", [node([(k, 0, k, 1, 1) for k in range(4)] + [(8, 0, 0, 1, 1)])] +
         [0] * 5, model.ERR_COUNT, 1),
        ("record header reserved", [model.record_command(1, 1 << 40)[0] | (1 << 22)],
         model.ERR_RESERVED, 2),
        ("record data bit 0", [model.record_command(1, 1)[0]], model.ERR_RESERVED, 2),
        ("record data bit 32", [model.record_command(1, 1 << 32)[0]], model.ERR_RESERVED, 2),
        ("entry reserved 9", [model.entry_command(0, 3, 0)[0] | (1 << 9)], model.ERR_RESERVED, 3),
        ("entry reserved 40", [model.entry_command(0, 3, 0)[0] | (1 << 40)], model.ERR_RESERVED, 3),
        ("entry reserved 200", [model.entry_command(1, 3, 0)[0] | (1 << 200)], model.ERR_RESERVED, 3),
        ("spt data bit 63", [model.entry_command(0, 3, 1 << 63)[0]], model.ERR_RESERVED, 3),
        ("vdef data bit 21", [model.entry_command(1, 3, 1 << 21)[0]], model.ERR_RESERVED, 3),
        ("spt reserved and index", [model.entry_command(0, 300, 1 << 63)[0]], model.ERR_RESERVED, 3),
        ("spt index 256", model.entry_command(0, 256, 0), model.ERR_ENTRY, 3),
        ("vdef index 8192", model.entry_command(1, 8192, 0), model.ERR_ENTRY, 3),
        ("spt length 0", model.entry_command(0, 5, model.spt_entry(1, 0, 0, 0, 0, 0)),
         model.ERR_ENTRY, 3),
        ("spt length 25", model.entry_command(0, 5, model.spt_entry(1, 0, 0, 25, 0, 0)),
         model.ERR_ENTRY, 3),
        ("reassign reserved", [model.reassign_command(1, 0, 1)[0] | (1 << 19)], model.ERR_RESERVED, 4),
        ("reassign level 8 and engine 4", model.reassign_command(8, 0, 4), model.ERR_LEVEL, 4),
        ("reassign engine 4", model.reassign_command(7, 0, 4), model.ERR_ENGINE, 4),
        ("flip header reserved", [model.flip_command([(1, 2, 3)])[0] | (1 << 14)] +
         model.flip_command([(1, 2, 3)])[1:], model.ERR_RESERVED, 5),
        ("flip count 0", [model.OP_FLIP], model.ERR_COUNT, 5),
        ("flip count 33", [model.OP_FLIP | (33 << 8)], model.ERR_COUNT, 5),
        ("flip payload bit 240", model.flip_command([(1, 2, 3)] * 8)[:2] +
         [model.flip_command([(1, 2, 3)] * 8)[2] | (1 << 240)], model.ERR_RESERVED, 5),
        ("flip unused entry", [model.flip_command([(1, 2, 3)] * 4)[0],
                               model.flip_command([(1, 2, 3)] * 4)[1] | (1 << (5 * 40 + 3))],
         model.ERR_RESERVED, 5),
        ("fence reserved 8", [model.fence_command(5)[0] | (1 << 8)], model.ERR_RESERVED, 6),
        ("fence reserved 128", [model.fence_command(5)[0] | (1 << 128)], model.ERR_RESERVED, 6),
    ]
    cases += ecmp_malformed_cases(geometry)
    good = [
        ("node word at the tile end", [node([(0, 0, geometry.words - 7, 7, 0)])] + [0] * 7),
        ("spt length 24", model.entry_command(0, 255, model.spt_entry(1, 0, 0, 24, 0, 0))),
        ("spt invalid with length 0", model.entry_command(0, 5, model.spt_entry(0, 0, 0, 0, 0, 0))),
        ("vdef index 8191", model.entry_command(1, 8191, model.vdef_entry(1, 7))),
        ("flip of 32", model.flip_command([(geometry.buckets - 1, 1, 2)] * 32)),
        ("node of 4 commits", model.node_command([(k, 0, k, 1, 1) for k in range(4)] + [(7, 1, 0, 4, 0)],
                                                 list(range(8)))),
        ("node of 8 targets", model.node_command([(7, geometry.tiles - 1, k, 1, 0) for k in range(8)],
                                                 list(range(8)))),
    ]
    good += ecmp_good_cases(geometry)
    if geometry.tiles < 16:
        cases += [
            ("node tile", [node([(1, geometry.tiles, 0, 1, 0)]), 1], model.ERR_TILE, 1),
            ("node tile and word", [node([(1, geometry.tiles, 1023, 1, 0)]), 1], model.ERR_TILE, 1),
            ("node level and tile", [node([node_ok, (9, geometry.tiles, 0, 1, 0)]), 1, 2],
             model.ERR_LEVEL, 1),
            ("reassign tile and engine", model.reassign_command(1, geometry.tiles, 4), model.ERR_TILE, 4),
        ]
    if geometry.records < (1 << 14):
        cases += [
            ("record slot", model.record_command(geometry.records, 0), model.ERR_SLOT, 2),
            ("record slot and reserved", [model.record_command(geometry.records, 1)[0]],
             model.ERR_RESERVED, 2),
        ]
    if geometry.buckets < (1 << 12):
        bad = [(geometry.buckets, 0, 0)]
        cases += [
            ("flip bucket", model.flip_command([(0, 1, 1)] * 7 + bad), model.ERR_BUCKET, 5),
            ("flip bucket before a reserved beat",
             model.flip_command(bad + [(0, 1, 1)] * 7)[:2] +
             [model.flip_command(bad + [(0, 1, 1)] * 7)[2] | (1 << 255)], model.ERR_RESERVED, 5),
        ]
    return cases, good


def member_words(count, seed=0):
    return [model.member_word((seed + 3 * k) & 0xFFFFF, (seed + 3 * k + 1) & 0xFFFFF, k) for k in range(count)]


def ecmp_malformed_cases(geometry):
    """(name, beats, code, opcode) of group and member writes that must halt the ring."""
    group = model.group_command
    member = model.member_command
    slots = geometry.slots
    words = geometry.member_words
    one = member(0, member_words(1))
    two_commit = member(0, member_words(2), 1)

    def with_bits(beats, *bits):
        header = beats[0]
        for bit in bits:
            header |= 1 << bit
        return [header] + beats[1:]

    cases = [
        ("group header reserved 20", with_bits(group(1, 0, 2), 20), model.ERR_RESERVED, 7),
        ("group header reserved 63", with_bits(group(1, 0, 2), 63), model.ERR_RESERVED, 7),
        ("group reserved 128", with_bits(group(1, 0, 2), 128), model.ERR_RESERVED, 7),
        ("group reserved 255", with_bits(group(1, 0, 2), 255), model.ERR_RESERVED, 7),
        ("group entry reserved 14", with_bits(group(1, 0, 2), 64 + 14), model.ERR_RESERVED, 7),
        ("group entry reserved 15", with_bits(group(1, 0, 2), 64 + 15), model.ERR_RESERVED, 7),
        ("group entry reserved 27", with_bits(group(1, 0, 2), 64 + 27), model.ERR_RESERVED, 7),
        ("group entry reserved 63", with_bits(group(1, 0, 2), 64 + 63), model.ERR_RESERVED, 7),
        ("group reserved and size", with_bits(group(1, 1, 2047), 64 + 30), model.ERR_RESERVED, 7),
        ("group size 1025", group(2, 0, 1025), model.ERR_GROUP, 7),
        ("group size 2047", group(2, 0, 2047), model.ERR_GROUP, 7),
        ("group odd base", group(3, 1, 2), model.ERR_GROUP, 7),
        ("group odd base of size 0", group(3, slots - 1, 0), model.ERR_GROUP, 7),
        ("group past the member table", group(4, slots - 2, 4), model.ERR_GROUP, 7),
        ("group base at 16382", group(4, (1 << 14) - 2, 4), model.ERR_GROUP, 7),
        ("member header reserved 9", with_bits(one, 9), model.ERR_RESERVED, 8),
        ("member header reserved 15", with_bits(one, 15), model.ERR_RESERVED, 8),
        ("member header reserved 29", with_bits(one, 29), model.ERR_RESERVED, 8),
        ("member header reserved 31", with_bits(one, 31), model.ERR_RESERVED, 8),
        ("member header reserved 41", with_bits(one, 41), model.ERR_RESERVED, 8),
        ("member header reserved 255", with_bits(one, 255), model.ERR_RESERVED, 8),
        ("member reserved and commit of two", with_bits(two_commit, 30), model.ERR_RESERVED, 8),
        ("member commit of two", two_commit, model.ERR_COUNT, 8),
        ("member commit of 512, header and a beat", member(0, member_words(512), 1)[:2], model.ERR_COUNT, 8),
        ("member commit of two past the end", member(words - 1, member_words(2), 1), model.ERR_COUNT, 8),
        ("member run past the end", member(words - 3, member_words(4)), model.ERR_MEMBER, 8),
        ("member of 512 past the end, header and a beat", member(words - 511, member_words(512))[:2],
         model.ERR_MEMBER, 8),
    ]
    if slots < (1 << 14):
        cases += [
            ("member word 8191", member(8191, member_words(1), 1), model.ERR_MEMBER, 8),
            ("group base past the member table", group(4, slots + 2, 0), model.ERR_GROUP, 7),
            ("member first past the end", member(words, member_words(1)), model.ERR_MEMBER, 8),
            ("member committed first past the end", member(words, member_words(1), 1), model.ERR_MEMBER, 8),
        ]
    if geometry.groups < (1 << 12):
        cases += [
            ("group number", group(geometry.groups, 0, 2), model.ERR_GROUP, 7),
            ("group number 4095 and reserved", with_bits(group(4095, 0, 2), 21), model.ERR_RESERVED, 7),
        ]
    return cases


def ecmp_good_cases(geometry):
    """Group and member writes at the limits of the geometry, which must execute."""
    group = model.group_command
    member = model.member_command
    slots = geometry.slots
    words = geometry.member_words
    five = member(7, member_words(5, 9))
    # the lanes after the fifth word of the last beat are ignored
    five[-1] |= 0xABCD << 64 | 1 << 255
    return [
        ("group at the table ends", group(geometry.groups - 1, slots - 1024, 1024)),
        ("group of size 0 past the last slot", group(0, slots, 0)),
        ("group of odd size", group(5, 2, 3)),
        ("member last word committed", member(words - 1, member_words(1, 5), 1)),
        ("member run to the end", member(words - 124, member_words(124, 11))),
        ("member of five", five),
    ]


@cocotb.test()
async def test_malformed(dut):
    """Every malformed case halts with its code and stops fetching; software repairs the ring and restarts."""
    await run_malformed(dut, 2, *malformed_cases(GEOMETRY))


async def run_malformed(dut, seed_offset, cases, good, weights=(6, 2, 2, 1, 1, 1, 2, 2)):
    env = await start_env(dut, seed_offset, cmd_size=7, cpl_size=4)
    env.knobs.read_latency = (1, 60)
    env.knobs.write_latency = (1, 60)
    rng = random.Random(SEED + seed_offset)
    sw = Software(env)
    for name, beats in good:
        await sw.post(beats)
    await sw.post(model.fence_command(1))
    await env.settle()
    check(not env.halted, "a good command halted the ring")

    for number, (name, beats, code, opcode) in enumerate(cases):
        dut._log.info("malformed case: %s", name)
        for _ in range(rng.randint(0, 3)):
            await sw.post(random_command(rng, GEOMETRY, weights))
        first = await sw.post(beats)
        index = sw.index_of(first)
        for _ in range(rng.randint(1, 3)):
            await sw.post(random_command(rng, GEOMETRY, weights))
        halts = env.counts["halt_event"]
        await post_behind_error(env, sw, rng, first, weights)
        await expect_halt(env, code, opcode, index)
        check(env.counts["halt_event"] == halts + 1, f"{name}: no single halt event")
        check_fetch_stopped(env, sw, first, name)
        if number % 2:
            # skip the command by moving the consumer index
            await write_cons(env, sw.index_of(first + len(beats)))
        else:
            # rewrite it in place as fences and restart from the same index
            for position in range(first, first + len(beats)):
                sw.rewrite(position, model.fence_command(position)[0])
        await restart(env, sw)
    await sw.post(model.fence_command(2))
    await env.settle()
    check(not env.halted, "the ring halted after the last repair")
    check_consumed(env, sw)


@cocotb.test()
async def test_fetch_errors(dut):
    """SLVERR and DECERR act only when execution reaches the command holding the beat, and stop fetching."""
    env = await start_env(dut, 3, cmd_size=7, cpl_size=3)
    env.knobs.read_latency = (1, 120)
    rng = random.Random(SEED + 3)
    sw = Software(env)
    node = model.node_command([(3, 4, 10, 1, 1), (5, 6, 20, 4, 0)], [11, 12, 13, 14, 15])
    flip = model.flip_command([(k, k + 1, k + 2) for k in range(10)])
    member = model.member_command(100, member_words(10, 3))
    member_commit = model.member_command(17, member_words(1, 4), 1)
    cases = [
        ("record header", model.record_command(9, 1 << 100), {0: model.RESP_SLVERR}, model.ERR_SLVERR, 0),
        ("node payload", node, {3: model.RESP_DECERR}, model.ERR_DECERR, model.OP_NODE),
        ("node first payload", node, {1: model.RESP_SLVERR}, model.ERR_SLVERR, model.OP_NODE),
        ("flip payload", flip, {2: model.RESP_SLVERR}, model.ERR_SLVERR, model.OP_FLIP),
        ("flip error after reserved", flip[:1] + [flip[1] | (1 << 250)] + flip[2:],
         {2: model.RESP_DECERR}, model.ERR_DECERR, model.OP_FLIP),
        ("fence header", model.fence_command(77), {0: model.RESP_DECERR}, model.ERR_DECERR, 0),
        ("member payload", member, {2: model.RESP_SLVERR}, model.ERR_SLVERR, model.OP_MEMBER),
        ("member last payload", member, {3: model.RESP_DECERR}, model.ERR_DECERR, model.OP_MEMBER),
        ("member commit payload", member_commit, {1: model.RESP_DECERR}, model.ERR_DECERR, model.OP_MEMBER),
        ("member header", member, {0: model.RESP_SLVERR}, model.ERR_SLVERR, 0),
        ("group header", model.group_command(3, 4, 6), {0: model.RESP_DECERR}, model.ERR_DECERR, 0),
    ]
    repairs = {"flip error after reserved": flip}
    for name, beats, resps, code, opcode in cases:
        dut._log.info("fetch error case: %s", name)
        for _ in range(rng.randint(1, 4)):
            await sw.post(random_command(rng, GEOMETRY))
        first = await sw.post(beats, resps)
        for _ in range(rng.randint(1, 3)):
            await sw.post(random_command(rng, GEOMETRY), {0: model.RESP_SLVERR} if rng.random() < 0.5 else None)
        await post_behind_error(env, sw, rng, first)
        await expect_halt(env, code, opcode, sw.index_of(first))
        check_fetch_stopped(env, sw, first, name)
        # the error was transient: the beats read fine on the next try
        for position in range(first, len(sw.stream)):
            sw.rewrite(position, sw.stream[position][0])
        for number, beat in enumerate(repairs.get(name, [])):
            sw.rewrite(first + number, beat)
        await restart(env, sw)
        await env.settle()
        check(not env.halted, f"{name}: halted again after the repair")

    # halt and restart while read bursts are still in flight: their beats must be dropped
    # A failed fence completion halts the ring only at the next command boundary and fetching goes on
    # until then, so with a long read latency and the ring kept full the halt meets outstanding bursts.
    env.knobs.read_latency = (300, 500)
    env.knobs.write_latency = (1, 4)
    in_flight = 0
    for attempt in range(4):
        name = f"failed fence completion with bursts in flight {attempt}"
        await env.settle()
        env.b_errors.append(model.RESP_SLVERR)
        first = await sw.post(model.fence_command(0xF100 + attempt))
        fence = [event for event in sw.model.events if event.kind == "fence" and event.position == first][-1]
        deadline = env.cycle + 20000
        command = random_command(rng, GEOMETRY)
        while not env.halted:
            check(env.cycle < deadline, f"{name}: no halt after the failed completion")
            if len(command) <= sw.space():
                await sw.post(command)
                command = random_command(rng, GEOMETRY)
            else:
                await env.cycles(1)
        halted_at = env.cycle
        check(env.counts["cpl_error"] == attempt + 1, f"{name}: no completion write error event")
        check(env.halt_code == model.ERR_SLVERR and env.halt_opcode == model.OP_FENCE,
              f"{name}: halt code {env.halt_code} opcode {env.halt_opcode}")
        halt_before(env, sw, boundary_position(sw, env.cmd_cons, first))
        await env.cycles(rng.choice((0, 0, rng.randint(1, 150))))
        check(not env.idle, f"{name}: RING_IDLE with a held completion")
        late = [request for request in env.ar_requests if request.raised > halted_at]
        check(not late, f"{name}: read requests while halted: {late[:4]}")
        restarted_at = env.cycle
        await restart(env, sw)
        in_flight += len(env.read_bursts)
        await env.settle()
        written = [cycle for channel, seq, cycle in env.log if channel == "cpl" and seq == fence.seq]
        check(len(written) == 2 and written[1] > restarted_at,
              f"{name}: the held completion was written at {written}, restart at {restarted_at}")
        done = [(channel, seq) for channel, seq, cycle in env.log if cycle > restarted_at]
        check(len(done) == len(set(done)), f"{name}: a write, token or completion done twice")
        check_consumed(env, sw)
    dut._log.info("read bursts in flight at the restarts: %d", in_flight)
    check(in_flight > 0, "no read burst was in flight at a restart")
    env.knobs.read_latency = (1, 120)

    # a malformed command ahead of a failed beat halts with its own code
    first = await sw.post(model.reassign_command(9, 0, 0))
    await sw.post(model.fence_command(3), {0: model.RESP_SLVERR})
    await post_behind_error(env, sw, rng, first)
    await expect_halt(env, model.ERR_LEVEL, model.OP_REASSIGN, sw.index_of(first))
    check_fetch_stopped(env, sw, first, "malformed command ahead of a failed beat")
    check_counters(env)


@cocotb.test()
async def test_completion_ring_full(dut):
    """A full completion ring holds fences as pending, then execution, then an error completion."""
    env = await start_env(dut, 4, cmd_size=6, cpl_size=2)
    env.auto_consume = False
    rng = random.Random(SEED + 4)
    sw = Software(env)
    fences = []
    for number in range(8):
        await sw.post(random_command(rng, GEOMETRY, weights=(1, 1, 1, 1, 1, 0)))
        fences.append(await sw.post(model.fence_command(0xF000 + number)))
    await env.wait_for(lambda: env.dut_cpl_prod == 3, 20000, "three completions")
    await env.cycles(1500)
    check(env.completion_writes == 3, f"{env.completion_writes} completions in a ring of four")
    # three written and four pending: the eighth fence waits for room
    check(env.cmd_cons == sw.index_of(fences[7]),
          f"CMD_CONS {env.cmd_cons}, expected the eighth fence at {sw.index_of(fences[7])}")
    check(not env.idle, "RING_IDLE with completions pending")

    env.auto_consume = True
    await env.settle()
    check(env.completion_writes == 8 and env.dut_cpl_prod == 0 and env.cpl_phase == 1,
          "the completion ring did not wrap twice")

    # fill the ring again, then an error completion must wait too
    env.auto_consume = False
    env.cpl_cons = env.dut_cpl_prod
    for number in range(3):
        await sw.post(model.fence_command(0xE000 + number))
    await env.wait_for(lambda: env.dut_cpl_prod == (env.cpl_cons + 3) % 4, 20000, "a full ring")
    first = await sw.post(model.entry_command(0, 999, 0))
    await env.cycles(1500)
    check(not env.halted and env.completion_writes == 11,
          "the error completion was written into a full ring")
    env.auto_consume = True
    await expect_halt(env, model.ERR_ENTRY, model.OP_ENTRY, sw.index_of(first))
    check_counters(env)


def boundary_position(sw, index, after):
    """Position of the command boundary at ring index, past position after."""
    for position in sw.model.command_positions + [len(sw.stream)]:
        if position > after and sw.index_of(position) == index:
            return position
    raise CheckError(f"CMD_CONS {index} is not a command boundary after position {after}")


def halt_before(env, sw, position):
    """The ring halted with the command at position not started: drop what follows.

    Only the token of an error found there may have gone, since its completion was voided.
    """
    done = [event.seq for event in sw.model.events if event.position < position]
    stop = max(done) if done else env.seq_base - 1
    errors = {event.seq for event in sw.model.events if event.kind == "error"}
    late = [(channel, seq) for channel, seq, _ in env.log
            if seq > stop and not (channel == "tok" and seq in errors)]
    check(not late, f"{late[:4]} done past the command the ring halted at")
    env.cut_after(stop, strict=False)
    sw.model.rewind_to_command(position)


@cocotb.test()
async def test_completion_write_error(dut):
    """A failed fence completion halts the ring at a command boundary and is written again."""
    env = await start_env(dut, 5, cmd_size=6, cpl_size=3)
    rng = random.Random(SEED + 5)
    sw = Software(env)
    env.b_errors.extend([model.RESP_OKAY, model.RESP_SLVERR])
    for number in range(3):
        await sw.post(random_command(rng, GEOMETRY, weights=(1, 1, 1, 1, 1, 0)))
        await sw.post(model.fence_command(0xA000 + number))
    await env.wait_for(lambda: env.halted, 20000, "the halt after the failed write")
    check(env.counts["cpl_error"] == 1, "no completion write error event")
    check(env.halt_code == model.ERR_SLVERR and env.halt_opcode == model.OP_FENCE,
          f"halt code {env.halt_code} opcode {env.halt_opcode}")
    check(env.dut_cpl_prod == 1, f"CPL_PROD {env.dut_cpl_prod} after one good completion")
    failed = [e for e in sw.model.events if e.kind == "fence"][1]
    position = boundary_position(sw, env.cmd_cons, failed.position)
    halt_before(env, sw, position)
    await env.wait_for(lambda: env.units_empty(), 5000, "the units to drain")
    check(not env.idle, "RING_IDLE with a held completion")
    await restart(env, sw)
    await env.settle()
    check(env.dut_cpl_prod == 3 and not env.halted, "the fence was not posted again")
    check(env.host.read(env.cpl_base + 32)[0] & ((1 << 64) - 1) == 0xA001,
          "slot 1 does not hold the fence written again")

    # a failed write of an error completion keeps the error's code
    env.b_errors.append(model.RESP_DECERR)
    first = await sw.post(model.reassign_command(1, 0, 5))
    await env.wait_for(lambda: env.halted, 20000, "the halt")
    check(env.halt_code == model.ERR_ENGINE and env.counts["cpl_error"] == 2,
          f"halt code {env.halt_code} after a failed error completion")
    check(env.cmd_cons == sw.index_of(first), "CMD_CONS left the failing command")
    check_counters(env)


@cocotb.test()
async def test_completion_retry(dut):
    """A failed fence completion with a later fence and an error completion pending behind it."""
    env = await start_env(dut, 12, cmd_size=6, cpl_size=3)
    rng = random.Random(SEED + 12)
    sw = Software(env)
    env.knobs.write_latency = (400, 400)
    env.b_errors.append(model.RESP_SLVERR)
    await sw.post(model.fence_command(0xB000))
    await sw.post(model.record_command(5, 1 << 100))
    await sw.post(model.fence_command(0xB001))
    await sw.post(model.node_command([(2, 3, 4, 1, 1), (4, 1, 9, 6, 0)], [random_beat(rng) for _ in range(7)]))
    first = await sw.post(model.reassign_command(2, 0, 7))
    await env.wait_for(lambda: env.halted, 20000, "the halt after the failed write")
    check(env.halt_code == model.ERR_SLVERR and env.halt_opcode == model.OP_FENCE,
          f"halt code {env.halt_code} opcode {env.halt_opcode}, expected the completion error")
    check(env.cmd_cons == sw.index_of(first), f"CMD_CONS {env.cmd_cons} at the halt")
    check(env.completion_writes == 1 and env.counts["cpl_error"] == 1,
          "a completion was written behind the failed one")
    # the error of the reassign is reported again when it executes again
    halt_before(env, sw, first)
    env.knobs.write_latency = (1, 40)
    await env.wait_for(lambda: env.units_empty(), 5000, "the units to drain")
    await restart(env, sw)
    await expect_halt(env, model.ERR_ENGINE, model.OP_REASSIGN, sw.index_of(first))
    check(env.dut_cpl_prod == 3, f"CPL_PROD {env.dut_cpl_prod}, expected three completions")
    check(env.host.read(env.cpl_base)[0] & ((1 << 64) - 1) == 0xB000, "slot 0 lost the first fence")
    check_counters(env)


@cocotb.test()
async def test_whole_command(dut):
    """A node command cut by a fetch error on its last beat commits nothing; repaired, it commits whole."""
    env = await start_env(dut, 13, cmd_size=8, cpl_size=3)
    rng = random.Random(SEED + 13)
    for commits in ([(3, 4, 10)], [(3, 4, 10), (6, 2, 7)]):
        sw = Software(env, origin_index=env.cmd_cons)
        await sw.post(model.fence_command(0xC000))
        await env.settle()
        targets = [(*commits[0], 1, 1), (5, 6, 20, 40, 0)] + [(*target, 1, 1) for target in commits[1:]]
        beats = model.node_command(targets, [random_beat(rng) for _ in range(40 + len(commits))])
        first = await sw.post(beats, {len(beats) - 1: model.RESP_SLVERR})
        await sw.post(model.fence_command(0xC001))
        await expect_halt(env, model.ERR_SLVERR, model.OP_NODE, sw.index_of(first))
        mine = {event.seq: event for event in sw.model.events if event.position == first}
        written = [(channel, seq) for channel, seq, _ in env.log
                   if seq in mine and mine[seq].kind != "error"]
        check(all(channel == "mem" for channel, _ in written) and len(written) == 40 - 2 + len(commits),
              f"the cut command wrote {written[-3:]} ({len(written)} in all), expected only its posted words")
        check(not any(event.commit for event in sw.model.events
                      if event.position == first and event.kind == "mem"),
              "the model expects a commit of the cut command")

        # software repairs the beat, rewrites CMD_CONS and restarts; the commits land in one group
        sw.rewrite(first + len(beats) - 1, beats[-1])
        await write_cons(env, sw.index_of(first))
        env.knobs.land_slow = 0.0
        env.tok_hold = env.cycle + 1500
        await restart(env, sw)
        await env.settle()
        env.knobs.land_slow = 0.05
        mine = [event.seq for event in sw.model.events
                if event.position == first and event.kind == "mem" and event.commit]
        check(len(mine) == len(commits), "the repaired command did not commit every target")
        check(any(set(mine) <= set(group) for group in env.groups),
              f"the commits {mine} did not go into force in one group: {env.groups[-4:]}")
        check(not env.halted, "halted after the repair")
    check_counters(env)


@cocotb.test()
async def test_commit_count(dut):
    """Four commit targets are legal; five is a COUNT error checked before any write."""
    env = await start_env(dut, 14, cmd_size=6, cpl_size=3)
    rng = random.Random(SEED + 14)
    sw = Software(env)
    four = [(level, 1, level, 1, 1) for level in range(4)] + [(7, 0, 0, 3, 0)]
    await sw.post(model.node_command(four, [random_beat(rng) for _ in range(7)]))
    await sw.post(model.fence_command(0xD000))
    await env.settle()
    writes = len(env.log)
    five = [(level, 1, level, 1, 1) for level in range(5)]
    first = await sw.post(model.node_command(five, [random_beat(rng) for _ in range(5)]))
    await sw.post(model.fence_command(0xD001))
    await expect_halt(env, model.ERR_COUNT, model.OP_NODE, sw.index_of(first))
    errors = {event.seq for event in sw.model.events if event.kind == "error"}
    check(all(seq in errors for _, seq, _ in env.log[writes:]), "a write of the COUNT case")
    await write_cons(env, sw.index_of(first + 6))
    await restart(env, sw)

    # the commit limit is checked with the header, ahead of a level error
    five_bad = five[:4] + [(9, 1, 4, 1, 1)]
    first = await sw.post(model.node_command(five_bad, [random_beat(rng) for _ in range(5)]))
    await expect_halt(env, model.ERR_COUNT, model.OP_NODE, sw.index_of(first))
    await write_cons(env, sw.index_of(first + 6))
    await restart(env, sw)

    # two commits to one tile, or to two tiles of one level, with posted targets around them: nothing written
    for name, targets in (
            ("one word", [(6, 3, 40, 2, 0), (2, 5, 17, 1, 1), (4, 0, 1, 1, 1), (2, 5, 17, 1, 1)]),
            ("one tile", [(2, 5, 17, 1, 1), (6, 3, 40, 2, 0), (2, 5, 18, 1, 1)]),
            ("one level", [(1, 0, 3, 1, 0), (5, 1, 8, 1, 1), (5, 9, 8, 1, 1), (0, 0, 0, 1, 1)]),
            ("one level and a bad level", [(3, 1, 3, 1, 1), (3, 2, 3, 1, 1), (12, 0, 0, 1, 0)])):
        writes = len(env.log)
        beats = model.node_command(targets, [random_beat(rng) for _ in range(sum(t[3] for t in targets))])
        first = await sw.post(beats)
        await sw.post(model.fence_command(0xD002))
        await expect_halt(env, model.ERR_COUNT, model.OP_NODE, sw.index_of(first))
        errors = {event.seq for event in sw.model.events if event.kind == "error"}
        extra = [(channel, seq) for channel, seq, _ in env.log[writes:] if seq not in errors]
        check(not extra, f"{name}: writes or tokens other than the error completion: {extra}")
        await write_cons(env, sw.index_of(first + len(beats)))
        await restart(env, sw)
        await env.settle()
    await sw.post(model.fence_command(0xD003))
    await env.settle()
    check(not env.halted, "halted after the COUNT cases")
    check_counters(env)


def group_kinds(env, sw, group):
    events = {event.seq: event for event in sw.model.events}
    kinds = []
    for seq in group:
        event = events[seq]
        kinds.append(f"{event.kind}{event.level}" if event.kind in ("mem", "aclw") else
                     f"{event.kind}{'v' if event.table else 's'}" if event.kind == "spt" else event.kind)
    return kinds


async def take_one(env, wait):
    """Intake takes the group on offer in exactly one cycle, wait cycles from now."""
    env.knobs.tok_ready = 1.0
    env.tok_hold = env.cycle + wait
    env.tok_until = env.tok_hold + 1
    await env.cycles(wait + 2)


async def start_settled(dut, seed_offset, cmd_size, **knobs):
    """A ring with short reads and no slow landings, which has completed one fence."""
    env = await start_env(dut, seed_offset, cmd_size=cmd_size, cpl_size=3)
    rng = random.Random(SEED + seed_offset)
    sw = Software(env)
    env.knobs.read_latency = (1, 20)
    env.knobs.land_slow = 0.0
    for name, value in knobs.items():
        setattr(env.knobs, name, value)
    await sw.post(model.fence_command(0x1))
    await env.settle()
    return env, rng, sw


def hold_groups(env):
    """Offer intake no group until offer_groups; the number of groups in force so far."""
    env.tok_until = 0
    return len(env.groups)


async def offer_groups(env, sw, first_group, offers, wait, **knobs):
    """Once every command is fetched, intake takes the group on offer offers times, wait cycles apart, then the
    knobs are set and the ring drains. Returns the kinds in each group that went into force since first_group."""
    await env.wait_for(lambda: env.cmd_cons == sw.prod, 5000, "the commands")
    for _ in range(offers):
        await take_one(env, wait)
    env.tok_until = None
    for name, value in knobs.items():
        setattr(env.knobs, name, value)
    await env.settle()
    return [group_kinds(env, sw, group) for group in env.groups[first_group:]]


@cocotb.test()
async def test_group_close(dut):
    """Groups close before a second commit to one RAM and before a commit behind unlanded writes."""
    env, rng, sw = await start_settled(dut, 15, 7)

    # a repeated RAM: the record, and the short-prefix and VRF-default entries that share a queue
    first_group = hold_groups(env)
    await sw.post(model.record_command(1, 1 << 64))
    await sw.post(model.entry_command(0, 3, model.spt_entry(1, 2, 0, 8, 5, 9)))
    await sw.post(model.entry_command(1, 77, model.vdef_entry(1, 5)))
    await sw.post(model.node_command([(2, 1, 1, 1, 1)], [random_beat(rng)]))
    await sw.post(model.record_command(2, 1 << 65))
    await sw.post(model.node_command([(3, 1, 1, 1, 1)], [random_beat(rng)]))
    await sw.post(model.reassign_command(4, 2, 1))
    await sw.post(model.record_command(3, 1 << 66))
    seen = await offer_groups(env, sw, first_group, 3, 200)
    dut._log.info("groups: %s", seen)
    check(seen == [["rec", "spts"], ["sptv", "mem2", "rec", "mem3", "map"], ["rec"]],
          f"groups {seen}, expected a close at the VRF default and at the third record")

    # a commit behind a posted write that has not landed closes the group
    env.knobs.land_delay = (250, 250)
    first_group = hold_groups(env)
    await sw.post(model.node_command([(1, 2, 3, 1, 1)], [random_beat(rng)]))
    await sw.post(model.node_command([(4, 2, 30, 2, 0)], [random_beat(rng), random_beat(rng)]))
    await sw.post(model.node_command([(2, 2, 3, 1, 1)], [random_beat(rng)]))
    await sw.post(model.record_command(3, 1 << 66))
    await sw.post(model.fence_command(0x2))
    await sw.post(model.record_command(4, 1 << 67))
    seen = await offer_groups(env, sw, first_group, 3, 400, land_delay=(1, 40))
    dut._log.info("groups: %s", seen)
    check(seen == [["mem1"], ["mem2", "rec", "fence"], ["rec"]],
          f"groups {seen}, expected a close at the unlanded write and after the fence")
    check_counters(env)


@cocotb.test()
async def test_command_one_group(dut):
    """Node commands of two, three and four commits go into force in one token, behind an open group and while
    intake takes every group it is offered, with their commits reaching the sequencer one by one."""
    env, rng, sw = await start_settled(dut, 17, 7)

    # behind an open group that holds none of the command's levels, and one that holds one of them
    for size in (2, 3, 4):
        for overlap in (False, True):
            first_group = hold_groups(env)
            levels = rng.sample(range(model.LEVELS), size)
            before = levels[0] if overlap else next(level for level in range(model.LEVELS) if level not in levels)
            await sw.post(model.record_command(size, 1 << 70))
            await sw.post(model.node_command([(before, 2, 9, 1, 1)], [random_beat(rng)]))
            targets = [(level, rng.randrange(GEOMETRY.tiles), rng.randrange(GEOMETRY.words), 1, 1)
                       for level in levels]
            command = await sw.post(model.node_command(targets, [random_beat(rng) for _ in targets]))
            await sw.post(model.entry_command(0, size, model.spt_entry(1, 2, 0, 8, 5, 9)))
            seen = await offer_groups(env, sw, first_group, 2, 200)
            dut._log.info("%d commits, overlap %s: groups %s", size, overlap, seen)
            expected = [["rec", f"mem{before}"], [f"mem{level}" for level in levels] + ["spts"]]
            check(seen == expected, f"groups {seen}, expected {expected}")
            mine = [event.seq for event in sw.model.events if event.position == command]
            check(any(set(mine) <= set(group) for group in env.groups), f"the commits {mine} were split")

    # intake takes every offer while commits trickle into the memory channel
    env.knobs.tok_ready = 1.0
    env.knobs.mem_ready = 0.2
    commands = []
    for number in range(30):
        size = rng.randint(1, 4)
        levels = rng.sample(range(model.LEVELS), size)
        targets = [(level, rng.randrange(GEOMETRY.tiles), rng.randrange(GEOMETRY.words - 4), 1, 1)
                   for level in levels]
        if rng.random() < 0.5:
            targets.insert(rng.randrange(len(targets) + 1), (rng.randrange(model.LEVELS), 0, 0, 3, 0))
        commands.append((size, await sw.post(model.node_command(
            targets, [random_beat(rng) for _ in range(sum(target[3] for target in targets))]))))
        await sw.post(random_command(rng, GEOMETRY, weights=(0, 2, 2, 1, 1, 1)))
    await env.settle()
    env.knobs.mem_ready = 1.0
    for size, position in commands:
        mine = [event.seq for event in sw.model.events
                if event.position == position and event.kind == "mem" and event.commit]
        check(len(mine) == size, f"{len(mine)} commits of a command of {size}")
        check(any(set(mine) <= set(group) for group in env.groups), f"the commits {mine} were split")
    check(not env.halted, "halted on good commands")
    check_counters(env)


@cocotb.test()
async def test_fence_no_barrier(dut):
    """Commands after a fence execute before its completion, which still waits for its drain."""
    env = await start_env(dut, 16, cmd_size=7, cpl_size=3)
    rng = random.Random(SEED + 16)
    sw = Software(env)
    env.knobs.write_latency = (1, 10)
    env.knobs.read_latency = (1, 50)
    await sw.post(model.fence_command(0x10))
    await env.settle()
    env.tok_hold = env.cycle + 1000
    fence = await sw.post(model.fence_command(0x11))
    await sw.post(model.record_command(7, 1 << 70))
    await sw.post(model.node_command([(6, 3, 40, 5, 0)], [random_beat(rng) for _ in range(5)]))
    second = await sw.post(model.fence_command(0x12))
    last = await sw.post(model.entry_command(0, 9, model.spt_entry(0, 0, 0, 0, 0, 0)))
    await env.wait_for(lambda: env.cmd_cons == sw.prod, 900, "the commands after the fence")
    check(env.tok_hold > env.cycle, "the token hold ended before the check")
    fence_seq = [event.seq for event in sw.model.events if event.position == fence][0]
    done_after = [channel for channel, seq, _ in env.log if seq > fence_seq]
    check("rec" in done_after and "spt" in done_after and done_after.count("mem") == 5,
          f"the commands after the fence did not execute: {done_after}")
    check(not any(channel == "cpl" and seq >= fence_seq for channel, seq, _ in env.log),
          "a completion was written before its token drained")
    await env.settle()
    cpl_order = [seq for channel, seq, _ in env.log if channel == "cpl"]
    check(cpl_order[-2:] == sorted(cpl_order[-2:]), "completions out of ring order")
    check_counters(env)


@cocotb.test()
async def test_ring_reset(dut):
    """Soft ring reset with read bursts and a completion in flight, then while halted."""
    env = await start_env(dut, 6, cmd_size=10, cpl_size=3)
    rng = random.Random(SEED + 6)
    sw = Software(env)
    resets = 0
    for attempt in range(3):
        env.knobs.read_latency = (200, 500)
        env.knobs.write_latency = (300, 500)
        sw = Software(env, origin_index=sw.prod)
        def in_flight():
            return env.write_responses and len(env.read_bursts) >= 2

        await post_random(sw, rng, 20)
        await env.settle()
        await sw.post(model.fence_command(0x4444 + attempt))
        for number in range(600):
            await sw.post(random_command(rng, GEOMETRY, weights=(6, 2, 2, 1, 1, 1)))
            if in_flight():
                break
        await env.wait_for(in_flight, 40000, "a completion and two read bursts in flight")
        dut._log.info("ring reset with %d bursts and %d writes in flight", len(env.read_bursts),
                      len(env.write_responses))
        reads = env.counts["ar"]
        await ring_reset(env, between=lambda: env.pulse("upd_restart"))
        check(env.counts["ar"] <= reads + 1, "new read bursts during the ring reset")
        check(not env.read_bursts and env.r_beat is None and not env.write_responses and env.b_beat is None,
              "ring reset done with host transfers in flight")
        check(env.cmd_cons == 0 and env.dut_cpl_prod == 0 and not env.halted,
              f"CMD_CONS {env.cmd_cons} CPL_PROD {env.dut_cpl_prod} halted {env.halted} after the reset")
        resets += 1
        check(env.counts["reset_event"] == resets, "no single RING_RESET_DONE event")
        follow_reset(env)
        await env.wait_for(lambda: env.units_empty(), 5000, "handed-over commands to finish")

        env.knobs.read_latency = (1, 500)
        env.knobs.write_latency = (1, 100)
        sw = Software(env)
        await post_random(sw, rng, 30)
        if attempt == 1:
            first = await sw.post(model.node_command([(9, 0, 0, 1, 0)], [0]))
            await expect_halt(env, model.ERR_LEVEL, model.OP_NODE, sw.index_of(first))
            await ring_reset(env)
            resets += 1
            check(not env.halted and env.halt_code == 0, "the ring reset left the halt")
            check(env.counts["reset_event"] == resets, "no single RING_RESET_DONE event")
            follow_reset(env)
            sw = Software(env)
            await post_random(sw, rng, 10)
        await sw.post(model.fence_command(0x5555))
        await env.settle()
        check_consumed(env, sw)

    # a ring reset while the error completion is being written: the halt it brings is cleared
    env.knobs.write_latency = (200, 300)
    first = await sw.post(model.reassign_command(8, 0, 0))
    await env.wait_for(lambda: env.expect_empty() and env.write_responses, 20000,
                       "the error completion write")
    await ring_reset(env)
    await env.cycles(5)
    check(env.counts["halt_event"] == 2, "the error completion did not halt the ring")
    check(not env.halted and env.cmd_cons == 0, "the ring reset left the halt of its own drain")
    follow_reset(env)
    sw = Software(env)
    await post_random(sw, rng, 10)
    await sw.post(model.fence_command(0x6666))
    await env.settle()
    check_counters(env)


@cocotb.test()
async def test_doorbell_at_reset(dut):
    """A doorbell in the first cycle after reset is held until init done."""
    env = UpdEnv(dut, SEED * 1000 + 7, geometry=GEOMETRY, cmd_size=8, cpl_size=3)
    rng = random.Random(SEED + 7)
    sw = Software(env)
    for number in range(12):
        await sw.post(random_command(rng, GEOMETRY), doorbell=False)
    await sw.post(model.fence_command(0x77), doorbell=False)
    await env.start(doorbell_first_cycle=lambda env: sw.ring_doorbell())
    await env.cycles(300)
    check(env.counts["ar"] == 0 and env.reads_before_init == 0, "a read before init done")
    check(env.reset_done == 1, "RING_RESET_DONE is not set after reset")
    env.init_done = 1
    await env.settle()
    check_consumed(env, sw)


@cocotb.test()
async def test_consumer_rewrite(dut):
    """Restart from a rewritten CMD_CONS after a halt, and a rewrite with RING_EN low."""
    env = await start_env(dut, 8, cmd_size=6, cpl_size=3)
    rng = random.Random(SEED + 8)
    sw = Software(env)
    for number in range(5):
        await sw.post(random_command(rng, GEOMETRY, WITHOUT_ECMP))
    first = await sw.post([0x42])
    skipped = []
    for number in range(3):
        skipped.append(await sw.post(model.record_command(number, 0xDEAD << 64)))
    for number in range(5):
        await sw.post(random_command(rng, GEOMETRY, WITHOUT_ECMP))
    await expect_halt(env, model.ERR_OPCODE, 0x42, sw.index_of(first))
    await write_cons(env, sw.index_of(skipped[-1] + 1))
    await env.cycles(20)
    check(env.halted, "a CMD_CONS write cleared the halt")
    await restart(env, sw)
    await env.settle()

    # with RING_EN low the producer moves but nothing is fetched until the rewrite
    env.ring_en = 0
    await env.cycles(10)
    reads = env.counts["ar"]
    positions = []
    for number in range(4):
        positions.append(await sw.post(random_command(rng, GEOMETRY, WITHOUT_ECMP), feed=False))
    await env.cycles(600)
    check(env.counts["ar"] == reads and env.cmd_cons == sw.index_of(positions[0]),
          "commands were fetched with RING_EN low")
    await write_cons(env, sw.index_of(positions[2]))
    sw.model.position = positions[2]
    sw.feed()
    env.ring_en = 1
    await sw.post(model.fence_command(0x99))
    await env.settle()
    check_consumed(env, sw)


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A power-up reset in mid-traffic leaves nothing behind; the ring starts clean."""
    env = await start_env(dut, 9, cmd_size=6, cpl_size=3)
    rng = random.Random(SEED + 9)
    sw = Software(env)
    await post_random(sw, rng, 25)
    await env.wait_for(lambda: len(env.read_bursts) >= 1 and env.log, 20000, "traffic")
    env.rst_n = 0
    env.init_done = 0
    await env.cycles(2)
    env.clear_models()
    env.cmd_prod = 0
    for name in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "upd_tok_valid", "mem_wr_valid",
                 "mem_map_wr_valid", "dir_rec_wr_valid", "dir_flip_wr_valid", "spt_wr_valid",
                 "ecmp_grp_wr_valid", "ecmp_mbr_wr_valid",
                 "m_axi_rready", "m_axi_bready", "upd_halted", "upd_cmd_cons", "upd_cpl_prod"):
        check(int(getattr(dut, name).value) == 0, f"{name} is not 0 in reset")
    check(int(dut.upd_reset_done.value) == 1, "RING_RESET_DONE is not 1 in reset")
    await env.cycles(4)
    env.rst_n = 1
    await env.cycles(20)
    env.init_done = 1
    sw = Software(env)
    await post_random(sw, rng, 20)
    await sw.post(model.fence_command(0x1234))
    await env.settle()
    check(env.cmd_cons == sw.prod, f"CMD_CONS {env.cmd_cons}, expected {sw.prod}")
    check(env.dut_cpl_prod == env.cpl_prod, "CPL_PROD after the reset")


@cocotb.test()
async def test_fetch_rate(dut):
    """Node words at a host latency of 500 cycles: one write every 4 cycles is the target."""
    env = await start_env(dut, 10, cmd_size=10, cpl_size=3)
    knobs = env.knobs
    knobs.arready = 1.0
    knobs.read_latency = (500, 500)
    knobs.rvalid = 1.0
    knobs.mem_ready = 1.0
    knobs.tok_ready = 1.0
    rng = random.Random(SEED + 10)
    sw = Software(env)
    for number in range(30):
        targets = [(k, rng.randrange(GEOMETRY.tiles), 0, 8, 0) for k in range(8)]
        await sw.post(model.node_command(targets, [random_beat(rng) for _ in range(64)]))
    await env.settle()
    writes = [cycle for channel, _, cycle in env.log if channel == "mem"]
    rate = (len(writes) - 1) / (writes[-1] - writes[0])
    dut._log.info("%d node words in %d cycles: %.3f words per cycle", len(writes),
                  writes[-1] - writes[0], rate)
    check(rate >= 0.25, f"{rate:.3f} node words per cycle at a 500-cycle host latency")


@cocotb.test()
async def test_ring_reset_storm(dut):
    """Ring resets at random moments: whatever was started finishes, the rest is dropped."""
    env = await start_env(dut, 11, cmd_size=7, cpl_size=2)
    rng = random.Random(SEED + 11)
    sw = Software(env)
    for attempt in range(30):
        env.knobs.read_latency = rng.choice(((1, 30), (1, 500)))
        env.knobs.flip_ready = rng.choice((0.1, 0.6))
        env.auto_consume = rng.random() < 0.6
        if rng.random() < 0.4:
            env.tok_hold = env.cycle + rng.randint(100, 1500)
        weights = rng.choice(((6, 2, 2, 1, 1, 1, 2, 2), (1, 1, 1, 1, 4, 3), (1, 1, 1, 0, 0, 6)))
        while True:
            command = random_command(rng, GEOMETRY, weights)
            if len(command) > sw.space():
                break
            await sw.post(command)
            if rng.random() < 0.05:
                await sw.post(model.reassign_command(8, 0, 0))
                break
        await env.cycles(rng.randint(10, 1200))
        await ring_reset(env)
        check(env.cmd_cons == 0 and env.dut_cpl_prod == 0 and not env.halted,
              f"attempt {attempt}: ring state after the reset")
        follow_reset(env)
        env.tok_hold = 0
        env.auto_consume = True
        await env.wait_for(lambda: env.units_empty(), 5000, "handed-over commands to finish")
        sw = Software(env)
    await post_random(sw, rng, 20)
    await sw.post(model.fence_command(0x7777))
    await env.settle()
    check(env.counts["reset_event"] == 30, "a ring reset without its event")
    check_counters(env)


def command_log(env, sw, position, channels):
    """Log entries (channel, seq, cycle) of the command at position, on the given channels."""
    mine = {event.seq for event in sw.model.events if event.position == position}
    return [entry for entry in env.log if entry[1] in mine and entry[0] in channels]


@cocotb.test()
async def test_member_cut(dut):
    """A ring reset or a CMD_CONS write cuts a posted member write while its payload is fetched: the words written
    stay, and the commits behind it never go into force."""
    env = await start_env(dut, 18, cmd_size=9, cpl_size=3)
    rng = random.Random(SEED + 18)
    sw = Software(env)
    count = min(model.MEMBER_WORDS_MAX, GEOMETRY.member_words)
    cuts = {"ring reset": 0, "CMD_CONS write": 0}
    for attempt in range(8):
        how = "ring reset" if attempt % 2 == 0 else "CMD_CONS write"
        env.knobs.read_latency = (1, 60)
        await sw.post(model.fence_command(0x1800 + attempt))
        await env.settle()
        env.knobs.read_latency = (100, 400)
        block = await sw.post(model.member_command(0, member_words(count, attempt)))
        behind = [await sw.post(model.member_command(5, member_words(1, attempt), 1)),
                  await sw.post(model.group_command(9, 0, count)),
                  await sw.post(model.node_command([(2, 1, 7, 1, 1)], [attempt]))]
        block_seqs = sorted(event.seq for event in sw.model.events if event.position == block)
        behind_seqs = {event.seq for event in sw.model.events if event.position in behind}

        def written():
            return [seq for channel, seq, _ in env.log if channel == "mbr" and seq in block_seqs]

        stop_after = rng.randint(1, count - 40)
        await env.wait_for(lambda: len(written()) >= stop_after, 40000, f"{stop_after} member words")
        env.ring_en = 0
        if how == "ring reset":
            await ring_reset(env)
            follow_reset(env)
        else:
            await write_cons(env, sw.prod)
            # the written index reads back at once, and the writes already passed on are taken after it
            await env.wait_for(lambda: env.idle, 5000, "the commands under execution to finish")
            env.cut_at_stop(how)
        await env.wait_for(lambda: env.units_empty() and env.expect_empty(), 5000, "the words written to land")
        words = written()
        check(words == block_seqs[:len(words)], f"{how}: the words written are not the first of the command")
        late = [(channel, seq) for channel, seq, _ in env.log if seq in behind_seqs]
        check(not late, f"{how}: commands behind the cut member write were done: {late[:4]}")
        dut._log.info("attempt %d: %s after %d member words, %d of %d written", attempt, how, stop_after,
                      len(words), count)
        if len(words) < count:
            cuts[how] += 1
        env.ring_en = 1
        if how == "ring reset":
            sw = Software(env)
        else:
            sw.model.position = len(sw.stream)
        await sw.post(model.fence_command(0x1A00 + attempt))
        await env.settle()
    check(all(cuts.values()), f"not every kind of stop cut the member write: {cuts}")
    check_counters(env)


@cocotb.test()
async def test_member_order(dut):
    """Posted member words land before the token of any later commit; group and member commits take their own
    token bits under the group-closing rules."""
    env, rng, sw = await start_settled(dut, 19, 8, member_land_slow=0.0)

    # the longest member write, to the last word
    count = min(model.MEMBER_WORDS_MAX, GEOMETRY.member_words)
    await sw.post(model.member_command(GEOMETRY.member_words - count, member_words(count, 5)))
    await sw.post(model.group_command(GEOMETRY.groups - 1, GEOMETRY.slots - 2 * count, 2 * count))
    await env.settle()

    # one commit per table in a group
    first_group = hold_groups(env)
    await sw.post(model.group_command(5, 0, 8))
    await sw.post(model.member_command(3, member_words(1, 1), 1))
    await sw.post(model.group_command(6, 8, 4))
    await sw.post(model.member_command(9, member_words(1, 2), 1))
    await sw.post(model.record_command(3, 1 << 66))
    await sw.post(model.member_command(10, member_words(1, 3), 1))
    seen = await offer_groups(env, sw, first_group, 3, 200)
    dut._log.info("groups: %s", seen)
    check(seen == [["grp", "mbr"], ["grp", "mbr", "rec"], ["mbr"]],
          f"groups {seen}, expected a close at the second group entry and at the third member word")

    # posted member words that have not landed hold every later commit, of any table
    env.knobs.member_land_delay = (250, 250)
    first_group = hold_groups(env)
    await sw.post(model.node_command([(1, 2, 3, 1, 1)], [random_beat(rng)]))
    block = await sw.post(model.member_command(40, member_words(9, 7)))
    await sw.post(model.group_command(7, 80, 18))
    await sw.post(model.node_command([(2, 2, 3, 1, 1)], [random_beat(rng)]))
    await sw.post(model.fence_command(0x2))
    await sw.post(model.record_command(4, 1 << 67))
    seen = await offer_groups(env, sw, first_group, 3, 400, member_land_delay=(1, 12))
    dut._log.info("groups: %s", seen)
    check(seen == [["mem1"], ["grp", "mem2", "fence"], ["rec"]],
          f"groups {seen}, expected a close at the group entry behind unlanded member words")
    words = {event.seq for event in sw.model.events if event.position == block}
    landed = max(cycle for seq, cycle in env.member_landings if seq in words)
    entry = [cycle for channel, seq, cycle in env.log if channel == "tok" and seq == max(words) + 1]
    check(entry and entry[0] > landed, f"the group entry's token at {entry} before the last word landed at {landed}")

    # a stream of member blocks and commits with slow and reordered landings across the tables
    env.knobs.tok_ready = 0.5
    env.knobs.member_land_slow = 0.2
    env.knobs.mbr_ready = 0.4
    groups = len(env.groups)
    for number in range(60):
        await sw.post(random_command(rng, GEOMETRY, weights=(2, 1, 0, 0, 0, 1, 3, 6)))
    await sw.post(model.fence_command(0x3))
    await env.settle()
    check(env.counts["member_landed"] == env.counts["member_posted"],
          f"{env.counts['member_landed']} member words landed of {env.counts['member_posted']}")
    check(len(env.groups) > groups + 10, "too few tokens in the member stream")
    check(not env.halted, "halted on good commands")
    check_counters(env)


def acl_malformed_cases(geometry):
    """(name, beats, code, opcode) of ACL writes that must halt the ring, and good ones at the limits."""
    root = model.acl_root_command
    words = model.acl_words_command
    rules = model.rule_rows_command
    row = model.rule_row
    entry = model.acl_root_entry(0x0412, 2, 1, 9)
    last_word = geometry.acl_words - 1
    last_row = geometry.acl_rows - 1
    good_rows = [row(number=k + 1, src_len=24, sport=(10, 20)) for k in range(3)]

    def with_bits(beats, *bits):
        header = beats[0]
        for bit in bits:
            header |= 1 << bit
        return [header] + beats[1:]

    cases = [
        ("opcode 12", [0x0C], model.ERR_OPCODE, 0x0C),
        ("opcode 12 shaped as a rule row write", [(rules(0, 0, [row()])[0] & ~0xFF) | 0x0C], model.ERR_OPCODE, 0x0C),
        ("opcode 255 shaped as an ACL word write", [(words(1, 0, [0])[0] & ~0xFF) | 0xFF], model.ERR_OPCODE, 0xFF),
        ("root header reserved 15", with_bits(root(1, 0, entry), 15), model.ERR_RESERVED, 9),
        ("root header reserved 63", with_bits(root(1, 0, entry), 63), model.ERR_RESERVED, 9),
        ("root entry reserved 34", with_bits(root(1, 0, entry), 64 + 34), model.ERR_RESERVED, 9),
        ("root entry reserved 63", with_bits(root(1, 0, entry), 64 + 63), model.ERR_RESERVED, 9),
        ("root reserved 128", with_bits(root(1, 1, entry), 128), model.ERR_RESERVED, 9),
        ("root reserved 255", with_bits(root(1, 1, entry), 255), model.ERR_RESERVED, 9),
        ("words header reserved 9", with_bits(words(0, 0, [1]), 9), model.ERR_RESERVED, 10),
        ("words header reserved 11", with_bits(words(0, 0, [1]), 11), model.ERR_RESERVED, 10),
        ("words header reserved 26", with_bits(words(0, 0, [1]), 26), model.ERR_RESERVED, 10),
        ("words header reserved 31", with_bits(words(0, 0, [1]), 31), model.ERR_RESERVED, 10),
        ("words header reserved 42", with_bits(words(0, 0, [1]), 42), model.ERR_RESERVED, 10),
        ("words header reserved 255", with_bits(words(0, 0, [1]), 255), model.ERR_RESERVED, 10),
        ("words reserved and level 8", with_bits(words(8, 0, [1]), 30), model.ERR_RESERVED, 10),
        ("words level 8", words(8, 0, [1]), model.ERR_LEVEL, 10),
        ("words level 15 and a run past the end", words(15, last_word, [1, 2]), model.ERR_LEVEL, 10),
        ("words level 9 and a commit of two", words(9, 0, [1, 2], 1), model.ERR_LEVEL, 10),
        ("words run past the end", words(3, last_word - 2, [1, 2, 3, 4]), model.ERR_WORD, 10),
        ("words first word 1023", words(3, 1023, [1]), model.ERR_WORD, 10),
        ("words run past the end and a commit of two", words(2, last_word, [1, 2], 1), model.ERR_WORD, 10),
        ("words commit of two", words(2, 0, [1, 2], 1), model.ERR_COUNT, 10),
        ("words commit of 40, header and a beat", words(2, 0, list(range(40)), 1)[:2], model.ERR_COUNT, 10),
        ("rules header reserved 9", with_bits(rules(0, 0, [row()]), 9), model.ERR_RESERVED, 11),
        ("rules header reserved 11", with_bits(rules(0, 0, [row()]), 11), model.ERR_RESERVED, 11),
        ("rules header reserved 26", with_bits(rules(0, 0, [row()]), 26), model.ERR_RESERVED, 11),
        ("rules header reserved 31", with_bits(rules(0, 0, [row()]), 31), model.ERR_RESERVED, 11),
        ("rules header reserved 45", with_bits(rules(0, 0, [row()]), 45), model.ERR_RESERVED, 11),
        ("rules header reserved 255", with_bits(rules(0, 0, [row()]), 255), model.ERR_RESERVED, 11),
        ("rules reserved and a commit of two", with_bits(rules(0, 0, good_rows[:2], 1), 28), model.ERR_RESERVED, 11),
        ("rules commit of two", rules(0, 0, good_rows[:2], 1), model.ERR_COUNT, 11),
        ("rules commit of two past the end", rules(15, last_row, good_rows[:2], 1), model.ERR_COUNT, 11),
        ("rules first row 1023", rules(0, 1023, [row()]), model.ERR_ROW, 11),
        ("rules run past the last bank", rules(15, last_row, good_rows[:2]), model.ERR_ROW, 11),
        ("rules of 8192, header only", [model.OP_RULES | (8191 << 32)], model.ERR_ROW, 11),
        ("row type 2", rules(0, 0, [row(kind=2)]), model.ERR_RESERVED, 11),
        ("row type 3 after two good rows", rules(3, 1, good_rows[:2] + [row(kind=3)]), model.ERR_RESERVED, 11),
        ("row bit 256", rules(0, 0, [row(reserved=1)]), model.ERR_RESERVED, 11),
        ("row bit 275 in the second row", rules(0, 0, [row(), row(reserved=1 << 19)]), model.ERR_RESERVED, 11),
        ("invalid row with bit 270", rules(0, 0, [row(kind=0, reserved=1 << 14)]), model.ERR_RESERVED, 11),
        ("row reserved and a bad length", rules(0, 0, [row(reserved=2, src_len=200)]), model.ERR_RESERVED, 11),
        ("ipv4 source length 33", rules(0, 0, [row(src_len=33)]), model.ERR_RULE, 11),
        ("ipv4 destination length 33 in the third row", rules(5, 2, good_rows[:2] + [row(dst_len=33)]),
         model.ERR_RULE, 11),
        ("ipv6 source length 129", rules(0, 0, [row(family=1, src_len=129)]), model.ERR_RULE, 11),
        ("ipv6 destination length 255", rules(0, 0, [row(family=1, dst_len=255)]), model.ERR_RULE, 11),
        ("source ports reversed", rules(0, 0, [row(sport=(81, 80))]), model.ERR_RULE, 11),
        ("destination ports reversed in the fourth row", rules(9, 4, good_rows + [row(dport=(0xFFFF, 0))]),
         model.ERR_RULE, 11),
        ("committed row with a bad length", rules(4, 2, [row(src_len=40)], 1), model.ERR_RULE, 11),
        ("committed row of type 2", rules(4, 2, [row(kind=2)], 1), model.ERR_RESERVED, 11),
    ]
    if geometry.acl_rows < 1024:
        cases.append(("rules first row out of range", rules(0, geometry.acl_rows, [row()]), model.ERR_ROW, 11))
    if geometry.acl_words < 1024:
        cases.append(("words first word out of range", words(0, geometry.acl_words, [1]), model.ERR_WORD, 10))
    odd = rules(6, 3, [row(number=k, dst_len=k) for k in range(5)])
    odd[-1] |= 0x5A5A << 200
    good = [
        ("root with every field", root(63, 1, model.acl_root_entry(0x3FFF, 7, 1, 0xFFFF))),
        ("words to the end of a level", words(7, geometry.acl_words - 5, list(range(5)))),
        ("word committed at the end", words(7, last_word, [0xAB], 1)),
        ("rules over a row boundary", rules(13, 2, [row(number=k) for k in range(5)])),
        ("rule committed at the last address", rules(15, last_row, [row(number=7)], 1)),
        ("rules to the last address", rules(12, last_row, [row(number=k) for k in range(4)])),
        ("invalid rows with any fields", rules(0, 5, [row(kind=0, src_len=255, dst_len=200, sport=(9, 1),
                                                          dport=(5, 4))] * 2)),
        ("ipv4 lengths 32 and equal ports", rules(1, 6, [row(src_len=32, dst_len=32, sport=(80, 80),
                                                             dport=(7, 7))])),
        ("ipv6 lengths 128", rules(2, 6, [row(family=1, src_len=128, dst_len=128)])),
        ("rules of odd count with a used high half", odd),
    ]
    return cases, good


ACL_WEIGHTS = (4, 1, 1, 1, 1, 1, 0, 0, 2, 3, 3)


@cocotb.test()
async def test_acl_malformed(dut):
    """Every ACL check and error code, in the specified order, with the rows before a failing row written."""
    await run_malformed(dut, 21, *acl_malformed_cases(GEOMETRY), weights=ACL_WEIGHTS)


@cocotb.test()
async def test_acl_stream(dut):
    """Random ACL root, word and rule row writes, posted and committed, among the other commands over a small
    ring that wraps many times, with slow and busy units."""
    env = await start_env(dut, 20, cmd_size=6, cpl_size=3)
    rng = random.Random(SEED + 20)
    sw = Software(env)
    for number in range(200):
        if number % 40 == 20:
            env.tok_hold = env.cycle + rng.choice((0, 300, 1500))
            env.knobs.tok_ready = rng.choice((0.05, 0.5, 1.0))
            env.knobs.acl_word_ready = rng.choice((0.2, 0.7, 1.0))
            env.knobs.acl_rule_ready = rng.choice((0.2, 0.7, 1.0))
            env.knobs.acl_land_slow = rng.choice((0.0, 0.05, 0.3))
            env.knobs.read_latency = rng.choice(((1, 20), (1, 500), (400, 500)))
        await sw.post(random_command(rng, GEOMETRY, weights=(2, 1, 1, 1, 1, 1, 1, 1, 2, 4, 4)))
    await sw.post(model.fence_command(0xAC1))
    await env.settle()
    check(not env.halted, "the ring halted on good commands")
    check(env.counts["command"] == sw.model.commands,
          f"{env.counts['command']} command strobes for {sw.model.commands} commands")
    kinds = {event.kind for event in sw.model.events}
    check({"root", "aclw", "rule"} <= kinds, f"the stream lacks an ACL write kind: {kinds}")
    committed = {event.kind for event in sw.model.events if event.kind in ("aclw", "rule") and event.commit}
    check(committed == {"aclw", "rule"}, f"the stream lacks a committed ACL word or row: {committed}")
    check(env.counts["acl_landed"] == env.counts["acl_posted"] and env.counts["acl_posted"] > 100,
          f"{env.counts['acl_landed']} ACL writes landed of {env.counts['acl_posted']}")
    check(sw.model.commands > (1 << env.cmd_size) // 8, "the ring did not wrap")
    check_consumed(env, sw)


@cocotb.test()
async def test_acl_fetch_errors(dut):
    """SLVERR and DECERR on the beats of ACL writes: a rule row fails with the first fetch error among its own
    beats, after its own checks only when its beats arrived whole, and the rows before it stay written."""
    env = await start_env(dut, 22, cmd_size=7, cpl_size=3)
    env.knobs.read_latency = (1, 120)
    rng = random.Random(SEED + 22)
    sw = Software(env)
    rules = model.rule_rows_command
    row = model.rule_row
    words5 = model.acl_words_command(4, 10, [random_beat(rng) for _ in range(5)])
    word_commit = model.acl_words_command(6, 3, [random_beat(rng)], 1)
    rows4 = rules(2, 3, [row(number=k, src_len=k) for k in range(4)])
    rows3 = rules(7, 1, [row(number=k, dst_len=k) for k in range(3)])
    row_commit = rules(5, 7, [row(number=3)], 1)
    reserved_first = rules(2, 3, [row(number=1, reserved=4)] + [row(number=k) for k in range(3)])
    root = model.acl_root_command(5, 1, model.acl_root_entry(0x2001, 3))
    cases = [
        ("root header", root, {0: model.RESP_SLVERR}, model.ERR_SLVERR, 0),
        ("words header", words5, {0: model.RESP_SLVERR}, model.ERR_SLVERR, 0),
        ("words payload", words5, {3: model.RESP_DECERR}, model.ERR_DECERR, model.OP_ACL_WORDS),
        ("words first payload", words5, {1: model.RESP_SLVERR}, model.ERR_SLVERR, model.OP_ACL_WORDS),
        ("word commit payload", word_commit, {1: model.RESP_DECERR}, model.ERR_DECERR, model.OP_ACL_WORDS),
        ("rules header", rows4, {0: model.RESP_DECERR}, model.ERR_DECERR, 0),
        ("rules first beat of a row", rows4, {1: model.RESP_SLVERR}, model.ERR_SLVERR, model.OP_RULES),
        ("rules beat shared by two rows", rows4, {2: model.RESP_DECERR}, model.ERR_DECERR, model.OP_RULES),
        ("rules last beat of a pair", rows4, {3: model.RESP_SLVERR}, model.ERR_SLVERR, model.OP_RULES),
        ("rules second pair", rows4, {5: model.RESP_DECERR}, model.ERR_DECERR, model.OP_RULES),
        ("rules second pair twice", rows4, {4: model.RESP_SLVERR, 6: model.RESP_DECERR}, model.ERR_SLVERR,
         model.OP_RULES),
        ("rules last beat of an odd count", rows3, {5: model.RESP_SLVERR}, model.ERR_SLVERR, model.OP_RULES),
        ("row commit payload", row_commit, {2: model.RESP_DECERR}, model.ERR_DECERR, model.OP_RULES),
        ("rules fetch error after a reserved row", reserved_first, {3: model.RESP_SLVERR}, model.ERR_RESERVED,
         model.OP_RULES),
        ("rules fetch error inside a reserved row", reserved_first, {2: model.RESP_DECERR}, model.ERR_DECERR,
         model.OP_RULES),
    ]
    repairs = {"rules fetch error after a reserved row": rows4, "rules fetch error inside a reserved row": rows4}
    for name, beats, resps, code, opcode in cases:
        dut._log.info("fetch error case: %s", name)
        for _ in range(rng.randint(1, 3)):
            await sw.post(random_command(rng, GEOMETRY, ACL_WEIGHTS))
        first = await sw.post(beats, resps)
        for _ in range(rng.randint(1, 3)):
            await sw.post(random_command(rng, GEOMETRY, ACL_WEIGHTS),
                          {0: model.RESP_SLVERR} if rng.random() < 0.5 else None)
        await post_behind_error(env, sw, rng, first, ACL_WEIGHTS)
        await expect_halt(env, code, opcode, sw.index_of(first))
        check_fetch_stopped(env, sw, first, name)
        mine = [event for event in sw.model.events if event.position == first and event.kind != "error"]
        written = [(channel, seq) for channel, seq, _ in env.log if seq in {event.seq for event in mine}]
        check(len(written) == len(mine), f"{name}: {len(written)} writes of the failing command, expected "
              f"{len(mine)}")
        for position in range(first, len(sw.stream)):
            sw.rewrite(position, sw.stream[position][0])
        for number, beat in enumerate(repairs.get(name, [])):
            sw.rewrite(first + number, beat)
        await restart(env, sw)
        await env.settle()
        check(not env.halted, f"{name}: halted again after the repair")
    check_counters(env)


def token_cycle(env, seq):
    cycles = [cycle for channel, logged, cycle in env.log if channel == "tok" and logged == seq]
    check(cycles, f"no token for event {seq}")
    return cycles[0]


def last_acl_landing(env, sw, position):
    writes = {event.seq for event in sw.model.events if event.position == position}
    landings = [cycle for seq, cycle in env.acl_landings if seq in writes]
    check(landings, f"no ACL write of the command at {position} landed")
    return max(landings)


@cocotb.test()
async def test_acl_order(dut):
    """ACL commits take the root, level and rule bits of the token under the group-closing rules, and posted
    ACL words and rule rows land before the token of any later commit or fence."""
    env, rng, sw = await start_settled(dut, 23, 8, acl_land_slow=0.0)
    root = model.acl_root_command
    words = model.acl_words_command
    rules = model.rule_rows_command
    row = model.rule_row

    # one commit per ACL RAM in a group, beside a node commit at the same level number
    first_group = hold_groups(env)
    await sw.post(root(1, 0, model.acl_root_entry(0x0401, 1)))
    await sw.post(words(2, 5, [random_beat(rng)], 1))
    await sw.post(rules(3, 4, [row(number=4)], 1))
    await sw.post(words(3, 6, [random_beat(rng)], 1))
    await sw.post(model.node_command([(2, 1, 1, 1, 1)], [random_beat(rng)]))
    await sw.post(words(2, 7, [random_beat(rng)], 1))
    await sw.post(root(2, 1, model.acl_root_entry(0x0402, 0)))
    await sw.post(rules(0, 9, [row(number=5)], 1))
    seen = await offer_groups(env, sw, first_group, 2, 200)
    dut._log.info("groups: %s", seen)
    check(seen == [["root", "aclw2", "rule", "aclw3", "mem2"], ["aclw2", "root", "rule"]],
          f"groups {seen}, expected a close at the second word of ACL level 2")

    # every ACL RAM in one group: a token with bits 23 to 32 all set
    first_group = hold_groups(env)
    await sw.post(rules(15, GEOMETRY.acl_rows - 1, [row(number=9)], 1))
    for level in reversed(range(model.ACL_LEVELS)):
        await sw.post(words(level, GEOMETRY.acl_words - 1 - level, [random_beat(rng)], 1))
    await sw.post(root(63, 1, model.acl_root_entry(0x0001, 7)))
    await sw.post(model.fence_command(0xAC2))
    seen = await offer_groups(env, sw, first_group, 1, 200)
    dut._log.info("groups: %s", seen)
    check(seen == [["rule"] + [f"aclw{level}" for level in reversed(range(model.ACL_LEVELS))] + ["root", "fence"]],
          f"groups {seen}, expected every ACL RAM and the fence in one group")

    # posted ACL words that have not landed hold a root commit and the commits behind it
    env.knobs.acl_land_delay = (250, 250)
    first_group = hold_groups(env)
    await sw.post(model.node_command([(1, 2, 3, 1, 1)], [random_beat(rng)]))
    block = await sw.post(words(4, 20, [random_beat(rng) for _ in range(9)]))
    committed = await sw.post(root(5, 0, model.acl_root_entry(0x0414, 3)))
    await sw.post(model.node_command([(2, 2, 3, 1, 1)], [random_beat(rng)]))
    await sw.post(model.fence_command(0xAC3))
    await sw.post(model.record_command(4, 1 << 67))
    seen = await offer_groups(env, sw, first_group, 3, 400, acl_land_delay=(1, 30))
    dut._log.info("groups: %s", seen)
    check(seen == [["mem1"], ["root", "mem2", "fence"], ["rec"]],
          f"groups {seen}, expected a close at the root entry behind unlanded ACL words")
    seq = [event.seq for event in sw.model.events if event.position == committed][0]
    landed = last_acl_landing(env, sw, block)
    check(token_cycle(env, seq) > landed, f"the root entry's token before the last word landed at {landed}")

    # posted rule rows hold a committed word of any level, a node commit and a fence: the open group closes
    # in front of each
    expected = {"aclw": [["rec"], ["aclw6", "rec"]], "mem": [["rec"], ["mem5", "rec"]],
                "fence": [["rec"], ["fence"], ["rec"]]}
    for follower in ("aclw", "mem", "fence"):
        env.knobs.acl_land_delay = (200, 200)
        first_group = hold_groups(env)
        await sw.post(model.record_command(5, 1 << 68))
        block = await sw.post(rules(9, 2, [row(number=k) for k in range(7)]))
        if follower == "aclw":
            committed = await sw.post(words(6, 1, [random_beat(rng)], 1))
        elif follower == "mem":
            committed = await sw.post(model.node_command([(5, 1, 1, 1, 1)], [random_beat(rng)]))
        else:
            committed = await sw.post(model.fence_command(0xAC4))
        await sw.post(model.record_command(6, 1 << 69))
        seen = await offer_groups(env, sw, first_group, len(expected[follower]), 300, acl_land_delay=(1, 30))
        dut._log.info("%s behind rule rows: groups %s", follower, seen)
        check(seen == expected[follower], f"groups {seen}, expected {expected[follower]}")
        seq = [event.seq for event in sw.model.events if event.position == committed][0]
        landed = last_acl_landing(env, sw, block)
        check(token_cycle(env, seq) > landed, f"the {follower} token before the last rule row landed at {landed}")

    # a stream of ACL blocks and commits with slow and reordered landings across the RAMs
    env.knobs.tok_ready = 0.5
    env.knobs.acl_land_slow = 0.2
    env.knobs.acl_rule_ready = 0.4
    groups = len(env.groups)
    for number in range(60):
        await sw.post(random_command(rng, GEOMETRY, weights=(2, 1, 0, 0, 0, 1, 1, 1, 3, 5, 5)))
    await sw.post(model.fence_command(0xAC5))
    await env.settle()
    check(env.counts["acl_landed"] == env.counts["acl_posted"],
          f"{env.counts['acl_landed']} ACL writes landed of {env.counts['acl_posted']}")
    check(len(env.groups) > groups + 10, "too few tokens in the ACL stream")
    check(not env.halted, "halted on good commands")
    check_counters(env)


@cocotb.test()
async def test_acl_cut(dut):
    """A ring reset or a CMD_CONS write cuts a posted rule row write while its payload is fetched: the rows
    written stay, and the commits behind it never go into force."""
    env = await start_env(dut, 24, cmd_size=9, cpl_size=3)
    rng = random.Random(SEED + 24)
    sw = Software(env)
    count = min(200, GEOMETRY.rules)
    cuts = {"ring reset": 0, "CMD_CONS write": 0}
    for attempt in range(6):
        how = "ring reset" if attempt % 2 == 0 else "CMD_CONS write"
        env.knobs.read_latency = (1, 60)
        await sw.post(model.fence_command(0x2800 + attempt))
        await env.settle()
        env.knobs.read_latency = (100, 400)
        block = await sw.post(model.rule_rows_command(0, 0, [random_rule_row(rng) for _ in range(count)]))
        behind = [await sw.post(model.rule_rows_command(3, 1, [random_rule_row(rng)], 1)),
                  await sw.post(model.acl_words_command(1, 2, [attempt], 1)),
                  await sw.post(random_root(rng))]
        block_seqs = sorted(event.seq for event in sw.model.events if event.position == block)
        behind_seqs = {event.seq for event in sw.model.events if event.position in behind}

        def written():
            return [seq for channel, seq, _ in env.log if channel == "rule" and seq in block_seqs]

        stop_after = rng.randint(1, count - 40)
        await env.wait_for(lambda: len(written()) >= stop_after, 40000, f"{stop_after} rule rows")
        env.ring_en = 0
        if how == "ring reset":
            await ring_reset(env)
            follow_reset(env)
        else:
            await write_cons(env, sw.prod)
            # the written index reads back at once, and the writes already passed on are taken after it
            await env.wait_for(lambda: env.idle, 5000, "the commands under execution to finish")
            env.cut_at_stop(how)
        await env.wait_for(lambda: env.units_empty() and env.expect_empty(), 5000, "the rows written to land")
        rows = written()
        check(rows == block_seqs[:len(rows)], f"{how}: the rows written are not the first of the command")
        late = [(channel, seq) for channel, seq, _ in env.log if seq in behind_seqs]
        check(not late, f"{how}: commands behind the cut rule row write were done: {late[:4]}")
        dut._log.info("attempt %d: %s after %d rule rows, %d of %d written", attempt, how, stop_after,
                      len(rows), count)
        if len(rows) < count:
            cuts[how] += 1
        env.ring_en = 1
        if how == "ring reset":
            sw = Software(env)
        else:
            sw.model.position = len(sw.stream)
        await sw.post(model.fence_command(0x2A00 + attempt))
        await env.settle()
    check(all(cuts.values()), f"not every kind of stop cut the rule row write: {cuts}")
    check_counters(env)


@cocotb.test()
async def test_acl_resets(dut):
    """Ring resets at random moments of ACL traffic, then a power-up reset in mid-traffic: what was started
    finishes, the rest is dropped, every ACL channel is idle in reset and the ring starts clean."""
    env = await start_env(dut, 25, cmd_size=7, cpl_size=2)
    rng = random.Random(SEED + 25)
    sw = Software(env)
    for attempt in range(12):
        env.knobs.read_latency = rng.choice(((1, 30), (1, 500)))
        env.knobs.acl_rule_ready = rng.choice((0.1, 0.7))
        env.knobs.acl_land_slow = rng.choice((0.0, 0.3))
        env.auto_consume = rng.random() < 0.6
        if rng.random() < 0.4:
            env.tok_hold = env.cycle + rng.randint(100, 1500)
        while True:
            command = random_command(rng, GEOMETRY, ACL_WEIGHTS)
            if len(command) > sw.space():
                break
            await sw.post(command)
        await env.cycles(rng.randint(10, 1200))
        await ring_reset(env)
        check(env.cmd_cons == 0 and env.dut_cpl_prod == 0 and not env.halted,
              f"attempt {attempt}: ring state after the reset")
        follow_reset(env)
        env.tok_hold = 0
        env.auto_consume = True
        await env.wait_for(lambda: env.units_empty(), 5000, "handed-over commands to finish")
        sw = Software(env)
    check(env.counts["reset_event"] == 12, "a ring reset without its event")
    check(env.counts["acl_posted"] > 0, "no posted ACL write before the resets")

    for _ in range(25):
        await sw.post(random_command(rng, GEOMETRY, ACL_WEIGHTS))
    def acl_traffic():
        return env.read_bursts and any(entry[0] in ("aclw", "rule") for entry in env.log[-20:])

    await env.wait_for(acl_traffic, 20000, "ACL traffic")
    env.rst_n = 0
    env.init_done = 0
    await env.cycles(2)
    env.clear_models()
    env.cmd_prod = 0
    for name in ("upd_tok_valid", "acl_root_wr_valid", "acl_word_wr_valid", "acl_rule_wr_valid",
                 "upd_write_waiting", "upd_cmd_cons", "upd_cpl_prod"):
        check(int(getattr(dut, name).value) == 0, f"{name} is not 0 in reset")
    await env.cycles(4)
    env.rst_n = 1
    await env.cycles(20)
    env.init_done = 1
    sw = Software(env)
    for _ in range(20):
        await sw.post(random_command(rng, GEOMETRY, ACL_WEIGHTS))
    await sw.post(model.fence_command(0x2C00))
    await env.settle()
    check_consumed(env, sw)

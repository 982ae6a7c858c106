"""Victim choices checked one by one against the model: DRRIP, secure tiers, masks, LFSR."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Tier

# Victim choices made one request at a time do not depend on when memory answers,
# so those tests and the fills ahead of the others get a 20-cycle memory.
FILL_LATENCY = 20


def read_latency(env, cycles):
    for part in env.memory.slices:
        part.latency = cycles


async def probe(env, lines, agent=16):
    """ReadOnce every line: the model predicts which hit, so residency is checked too."""
    for line in lines:
        await env.run(agent, Op.READ_ONCE, line)


@cocotb.test()
async def test_drrip_follower_and_leaders(dut):
    env = await setup(dut, ordered=True, seed=5, latency=FILL_LATENCY)
    # follower, SRRIP leader and BRRIP leader of slice 0 (256 sets: 0 and 63 lead)
    for set_index in (5, 0, 63):
        lines = env.lines_in_set(0, set_index, 24)
        for line in lines[:16]:
            await env.run(16, Op.READ_ONCE, line)
        for line in lines[:4]:
            await env.run(16, Op.READ_ONCE, line)
        for line in lines[16:]:
            await env.run(1, Op.READ_SHARED, line)
        await probe(env, lines[::3])
    env.report("DRRIP victims checked", env.scoreboard.counts["victims"])


@cocotb.test()
async def test_psel_moves_followers(dut):
    env = await setup(dut, ordered=True, seed=6, latency=FILL_LATENCY)
    # misses in the SRRIP leader push PSEL up, then misses in the BRRIP leader pull it down
    leader = env.lines_in_set(2, 0, 22)
    brrip = env.lines_in_set(2, 63, 22)
    follower = env.lines_in_set(2, 9, 18)
    for line in leader:
        await env.run(16, Op.READ_ONCE, line)
    for line in follower:
        await env.run(16, Op.READ_ONCE, line)
    for line in brrip + brrip[:12]:
        await env.run(16, Op.READ_ONCE, line)
    for line in follower:
        await env.run(16, Op.READ_ONCE, line)
    await probe(env, follower[:8])
    psel = env.model.slices[2].replacement.psel
    env.report("slice 2 PSEL in the model", psel)


@cocotb.test()
async def test_secure_tiers(dut):
    env = await setup(dut, ordered=True, seed=7, latency=FILL_LATENCY)
    await env.set_all_modes(secure=True)
    await env.set_quota(2, 3)
    lines = env.lines_in_set(1, 11, 26)
    # ways: 4 unheld, 5 held by core 4 in class 2 (over quota), 7 held by others in class 0
    for line in lines[:4]:
        await env.run(16, Op.READ_ONCE, line)
    for line in lines[4:9]:
        await env.run(4, Op.READ_SHARED, line, 2)
    for index, line in enumerate(lines[9:16]):
        await env.run(8 + index % 4, Op.READ_SHARED, line, 0)
    tiers = []
    for line in lines[16:26]:
        txn = await env.run(0, Op.READ_SHARED, line, 0)
        tiers.append(txn.expected.victim.tier)
    assert Tier.UNHELD in tiers and Tier.OWN in tiers, tiers
    await probe(env, lines)


@cocotb.test()
async def test_random_tier_and_seed(dut):
    env = await setup(dut, ordered=True, seed=8, latency=FILL_LATENCY)
    await env.set_all_modes(secure=True)
    await env.set_seed(3, 0x1D2C)
    lines = env.lines_in_set(3, 21, 24)
    for index, line in enumerate(lines[:16]):
        await env.run(1 + index % 15, Op.READ_SHARED, line, 1)
    tiers = []
    for line in lines[16:]:
        txn = await env.run(0, Op.READ_SHARED, line, 1)
        tiers.append(txn.expected.victim.tier)
    assert tiers.count(Tier.RANDOM) >= 1, tiers
    await probe(env, lines)


@cocotb.test()
async def test_way_masks(dut):
    env = await setup(dut, ordered=True, seed=9, latency=FILL_LATENCY)
    await env.set_all_modes(secure=False, masks=True)
    await env.set_way_mask(3, 0x000F)
    await env.set_way_mask(4, 0xFFF0)
    lines = env.lines_in_set(0, 77, 30)
    for line in lines[:20]:
        await env.run(2, Op.READ_SHARED, line, 4)
    for line in lines[20:]:
        await env.run(5, Op.READ_SHARED, line, 3)
    await env.set_all_modes(secure=True, masks=True)
    for line in lines[:6]:
        await env.run(6, Op.READ_UNIQUE, line, 3)
    await probe(env, lines)


@cocotb.test()
async def test_set_pinning(dut):
    """Fifteen attackers in class 1 with quota 4 against a victim core in class 2 with quota 8."""
    env = await setup(dut, ordered=True, seed=10, private_capacity=64, latency=FILL_LATENCY)
    await env.set_all_modes(secure=True)
    await env.set_quota(1, 4)
    await env.set_quota(2, 8)
    lines = env.lines_in_set(2, 33, 8 + 15 * 3)
    victim_lines, attacker_lines = lines[:8], lines[8:]
    for line in victim_lines:
        await env.run(0, Op.READ_SHARED, line, 2)
    for round_index in range(3):
        for attacker in range(1, 16):
            line = attacker_lines[(attacker - 1) * 3 + round_index]
            await env.run(attacker, Op.READ_SHARED, line, 1)
    held = sum(1 for line in victim_lines if env.model.entry(line) is not None)
    env.report("victim ways kept under set pinning", held)
    assert held >= 8
    await probe(env, victim_lines)


@cocotb.test()
async def test_set_pinning_steady_state(dut):
    """Attackers miss in one set concurrently; the victim's shielded lines must stay."""
    env = await setup(dut, seed=14, private_capacity=64)
    await env.set_all_modes(secure=True)
    await env.set_quota(1, 4)
    await env.set_quota(2, 8)
    lines = env.lines_in_set(1, 37, 8 + 15 * 5)
    victim_lines, attacker_lines = lines[:8], lines[8:]
    victim = env.cores[0]
    for line in victim_lines:
        await victim.request(Op.READ_SHARED, line, 2)
    pools = {core: attacker_lines[(core - 1) * 5:core * 5] for core in range(1, 16)}

    def attack():
        for core, pool in pools.items():
            agent = env.cores[core]
            if agent.outstanding() >= 2:
                continue
            line = agent.rng.choice(pool)
            if agent.busy(line) or any(p[1] == line for p in agent.pending_snoops):
                continue
            if agent.state(line) == Priv.I:
                agent.issue(Op.READ_SHARED, line, 1)
            elif agent.rng.random() < 0.2:
                agent.evict(line)
        for line in victim_lines:
            if victim.state(line) == Priv.I and not victim.busy(line):
                victim.issue(Op.READ_SHARED, line, 2)

    env.hooks.append(attack)
    await env.cycles(600)
    held = []
    misses = env.scoreboard.counts["memory_reads"]
    for _ in range(30):
        await env.cycles(50)
        held.append(sum(1 for line in victim_lines if victim.state(line) != Priv.I))
    misses = env.scoreboard.counts["memory_reads"] - misses
    env.hooks.remove(attack)
    await env.quiesce()
    env.report("victim lines held under set pinning (minimum over 1500 cycles)", min(held))
    env.report("attacker misses in the pinned set", misses)
    assert misses > 20, "the attackers made too few misses to test anything"
    assert min(held) >= 8, f"victim kept only {min(held)} of its 8 lines"


@cocotb.test()
async def test_set_pinning_twelve_lines(dut):
    """Set pinning with a victim working on 12 lines and its class quota raised to 12."""
    env = await setup(dut, seed=17, private_capacity=64)
    await env.set_all_modes(secure=True)
    await env.set_quota(1, 4)
    await env.set_quota(2, 12)
    lines = env.lines_in_set(1, 41, 12 + 15 * 5)
    victim_lines, attacker_lines = lines[:12], lines[12:]
    victim = env.cores[0]
    for line in victim_lines:
        await victim.request(Op.READ_SHARED, line, 2)
    pools = {core: attacker_lines[(core - 1) * 5:core * 5] for core in range(1, 16)}

    def attack():
        for core, pool in pools.items():
            agent = env.cores[core]
            if agent.outstanding() >= 2:
                continue
            line = agent.rng.choice(pool)
            if agent.busy(line) or any(p[1] == line for p in agent.pending_snoops):
                continue
            if agent.state(line) == Priv.I:
                agent.issue(Op.READ_SHARED, line, 1)
            elif agent.rng.random() < 0.2:
                agent.evict(line)
        for line in victim_lines:
            if victim.state(line) == Priv.I and not victim.busy(line):
                victim.issue(Op.READ_SHARED, line, 2)

    env.hooks.append(attack)
    await env.cycles(600)
    held = []
    misses = env.scoreboard.counts["memory_reads"]
    for _ in range(30):
        await env.cycles(50)
        held.append(sum(1 for line in victim_lines if victim.state(line) != Priv.I))
    misses = env.scoreboard.counts["memory_reads"] - misses
    env.hooks.remove(attack)
    await env.quiesce()
    env.report("victim lines held under set pinning with 12 lines (minimum over 1500 cycles)",
               min(held))
    env.report("victim lines held under set pinning with 12 lines (mean)",
               f"{sum(held) / len(held):.1f}")
    env.report("attacker misses in the pinned set", misses)
    assert misses > 20, "the attackers made too few misses to test anything"
    assert min(held) >= 8, f"victim kept only {min(held)} of its 12 lines"


def row_of(env, slice_index, set_index):
    return env.model.slices[slice_index].row(set_index)


@cocotb.test()
async def test_random_pick_on_snooped_way(dut):
    """Every way held by other cores, and the random pick starts on a way whose snoop is out."""
    env = await setup(dut, ordered=True, seed=18, private_capacity=64)
    await env.set_all_modes(secure=True)
    slice_index, set_index = 2, 30
    lines = env.lines_in_set(slice_index, set_index, 17)
    read_latency(env, FILL_LATENCY)
    for index, line in enumerate(lines[:16]):
        await env.run(8 + index % 8, Op.READ_SHARED, line, 0)
    read_latency(env, env.latency)
    replacement = env.model.slices[slice_index].replacement
    start = replacement.lfsr & 0xF
    row = row_of(env, slice_index, set_index)
    locked_line = row[start].line
    holder = next(core for core in range(16) if row[start].core_valid >> core & 1)
    expected_way = (start + 1) % 16
    expected_line = row[expected_way].line
    expected_holders = {core for core in range(16) if row[expected_way].core_valid >> core & 1}

    # a ReadUnique hit keeps the way locked while its holder takes 400 cycles to answer
    env.ordered = False
    env.cores[holder].snoop_delay = (400, 400)
    upgrade = env.cores[1].issue(Op.READ_UNIQUE, locked_line, 0)
    while not any(core == holder and line == locked_line
                  for core, _, line in env.scoreboard.snoop_log):
        await env.cycles(1)
    mark = len(env.scoreboard.snoop_log)
    miss = env.cores[0].issue(Op.READ_ONCE, lines[16], 3)
    await miss.done.wait()
    await upgrade.done.wait()
    await env.quiesce()
    victims = {(core, line) for core, kind, line in env.scoreboard.snoop_log[mark:]
               if line != locked_line}
    assert victims == {(core, expected_line) for core in expected_holders}, \
        f"LFSR start way {start} was locked: expected way {expected_way} (line " \
        f"{expected_line:#x}, holders {sorted(expected_holders)}), snoops {sorted(victims)}"
    if await env.counts.detect():
        assert await env.apb.read(regs.per_class(regs.RAND_COUNT, 3)) == 1
        assert await env.apb.read(regs.per_class(regs.XCORE_COUNT, 3)) == 1
        assert await env.apb.read(regs.per_agent(regs.CAUSED_COUNT, 0)) == 1
    else:
        raise AssertionError("the counts are not built, so the event was not checked")


@cocotb.test()
async def test_tag_error_on_chosen_victim(dut):
    """A single-bit tag error in the way the random pick takes is corrected, and the pick stands."""
    env = await setup(dut, ordered=True, seed=19, private_capacity=64)
    await env.set_all_modes(secure=True)
    slice_index, set_index = 1, 50
    # from seed 0x0008 the first pick starts at way 8 and the second at way 0
    await env.set_seed(slice_index, 0x0008)
    lines = env.lines_in_set(slice_index, set_index, 18)
    read_latency(env, FILL_LATENCY)
    for index, line in enumerate(lines[:16]):
        await env.run(8 + index % 8, Op.READ_SHARED, line, 0)
    read_latency(env, env.latency)
    await env.apb.write(regs.ERR_INJECT, slice_index | 1 << 4)
    await env.cycles(regs.CONFIG_DELAY + 2)

    # the first miss's fill writes the row and flips a bit of way 0, which the second miss picks
    env.ordered = False
    first = env.model.access(0, Op.READ_SHARED, lines[16], 0, env.core_view)
    second = env.model.access(16, Op.READ_ONCE, lines[17], 0, env.core_view)
    assert (first.victim.way, second.victim.way) == (8, 0), (first.victim, second.victim)
    mark = len(env.scoreboard.snoop_log)
    one = env.cores[0].issue(Op.READ_SHARED, lines[16], 0)
    await env.cycles(6)
    two = env.io.issue(Op.READ_ONCE, lines[17], 0)
    await one.done.wait()
    await two.done.wait()
    await env.quiesce()
    env.ordered = True
    expected = sorted(first.snoops + second.snoops)
    seen = sorted(env.scoreboard.snoop_log[mark:])
    assert seen == expected, f"snoops {seen}, expected {expected}"
    assert one.err == two.err == 0
    corrected = await env.apb.read(regs.TAG_CORR_COUNT)
    assert corrected >= 1, "the injected tag error was never corrected"
    assert not (await env.apb.read(regs.ERR_STATUS)) & 1, "a correctable error was logged"
    await probe(env, lines)


@cocotb.test()
async def test_mask_change_with_misses_in_flight(dut):
    """Six misses of one class in flight while its way mask moves from ways 0-3 to ways 4-7."""
    env = await setup(dut, ordered=True, seed=20, private_capacity=64)
    await env.set_all_modes(secure=False, masks=True)
    await env.set_way_mask(1, 0x000F)
    slice_index, set_index = 0, 40
    lines = env.lines_in_set(slice_index, set_index, 22)
    # every way held, so every eviction shows as a snoop
    read_latency(env, FILL_LATENCY)
    for index, line in enumerate(lines[:16]):
        await env.run(8 + index % 8, Op.READ_SHARED, line, 0)
    read_latency(env, env.latency)
    row = row_of(env, slice_index, set_index)
    way_of = {row[way].line: way for way in range(16)}
    env.ordered = False
    mark = len(env.scoreboard.snoop_log)
    misses = [env.cores[core].issue(Op.READ_SHARED, line, 1)
              for core, line in zip(range(6), lines[16:])]
    await env.cycles(3)
    await env.apb.write(regs.per_class(regs.WAY_MASK, 1), 0x00F0)
    for txn in misses:
        await txn.done.wait()
    await env.quiesce()

    # each miss evicted one line, old or new, and only from ways 0 to 7
    evicted = {line for _, kind, line in env.scoreboard.snoop_log[mark:]}
    assert len(evicted) == 6, f"six misses evicted {len(evicted)} lines"
    outside = sorted(way_of[line] for line in evicted if way_of.get(line, 0) >= 8)
    assert not outside, f"misses of class 1 evicted ways {outside}, outside both masks"
    reads = env.scoreboard.counts["memory_reads"]
    for line in [row[way].line for way in range(8, 16)]:
        await env.io.request(Op.READ_ONCE, line)
    assert env.scoreboard.counts["memory_reads"] == reads, "a line of ways 8 to 15 was lost"
    await env.quiesce()


@cocotb.test()
async def test_quota_change_with_misses_in_flight(dut):
    """Random-tier misses in flight while the holders' quota drops to 0, which empties tier 4."""
    env = await setup(dut, seed=25, private_capacity=64)
    await env.set_all_modes(secure=True)
    slice_index, set_index = 3, 45
    lines = env.lines_in_set(slice_index, set_index, 25)
    read_latency(env, FILL_LATENCY)
    for index, line in enumerate(lines[:16]):
        await env.cores[8 + index % 8].request(Op.READ_SHARED, line, 2)
    read_latency(env, env.latency)
    misses = [env.cores[core].issue(Op.READ_SHARED, line, 4)
              for core, line in zip(range(6), lines[16:])]
    await env.cycles(3)
    await env.apb.write(regs.per_class(regs.QUOTA, 2), 0)
    env.model.set_quota(2, 0)
    for txn in misses:
        await txn.done.wait()
    await env.quiesce()
    if not await env.counts.detect():
        raise AssertionError("the counts are not built, so the tiers were not checked")
    random_count = await env.apb.read(regs.per_class(regs.RAND_COUNT, 4))
    cross = await env.apb.read(regs.per_class(regs.XCORE_COUNT, 4))
    env.report("random-tier victims of the six misses across the quota change", random_count)
    # each miss took tier 4 with the old quota or tier 2 with the new one, and was cross-core
    assert cross == 6 and 0 <= random_count <= 6, (random_count, cross)

    # later misses see quota 0, so the class 2 lines are tier 2 and nothing is random
    for core, line in zip((6, 7, 0), lines[22:]):
        await env.cores[core].request(Op.READ_SHARED, line, 4)
    await env.quiesce()
    assert await env.apb.read(regs.per_class(regs.RAND_COUNT, 4)) == random_count
    assert await env.apb.read(regs.per_class(regs.XCORE_COUNT, 4)) == 9


async def follower_set_with_old_ways(env, lines, old_ways, holders=None):
    """Fill follower set 5 of slice 0 from a fresh reset and bring every way but old_ways to
    RRPV 0 with ReadOnce hits. holders maps a way to the core whose ReadShared fills it."""
    holders = holders or {}
    for way, line in enumerate(lines[:16]):
        if way in holders:
            await env.run(holders[way], Op.READ_SHARED, line)
        else:
            await env.run(16, Op.READ_ONCE, line)
    for way, line in enumerate(lines[:16]):
        if way not in old_ways:
            await env.run(16, Op.READ_ONCE, line)


@cocotb.test()
async def test_clean_shared_hit_keeps_rrpv(dut):
    """A CleanShared hit on the way of highest RRPV leaves it there, so the next miss takes it
    (ways 3 and 9 at RRPV 3, the lowest-numbered one goes)."""
    env = await setup(dut, ordered=True, seed=41, latency=FILL_LATENCY)
    lines = env.lines_in_set(0, 5, 17)
    await follower_set_with_old_ways(env, lines, (3, 9))
    clean = await env.run(16, Op.CLEAN_SHARED, lines[3])
    assert clean.expected.hit
    miss = await env.run(16, Op.READ_ONCE, lines[16])
    victim = miss.expected.victim
    assert (victim.way, victim.line) == (3, lines[3]), f"model victim way {victim.way}"
    # the victim is clean and unheld, so only the next reads show which line left
    await probe(env, [lines[9], lines[3]])


@cocotb.test()
async def test_clean_invalid_hit_keeps_rrpv(dut):
    """A CleanInvalid hit on way 3, the only way at RRPV 3, waits for core 5's snoop answer.
    A miss in the set meanwhile takes way 0 among the others at RRPV 0, and the locked way's
    RRPV of 3 leaves the set unaged. After fills and hits bring every way to 0, the next miss
    takes way 0. A CleanInvalid that set way 3 to 0 would let the set age to 3, and that miss
    would then take way 1."""
    env = await setup(dut, ordered=True, seed=42, latency=FILL_LATENCY)
    lines = env.lines_in_set(0, 5, 19)
    await follower_set_with_old_ways(env, lines, (3,), holders={3: 5})
    holder = env.cores[5]
    assert holder.state(lines[3]) != Priv.I

    # the model applies the miss beside the locked way, then the CleanInvalid
    env.ordered = False
    beside = env.model.access(16, Op.READ_ONCE, lines[16], locked=1 << 3)
    env.model.access(16, Op.CLEAN_INVALID, lines[3], cores=env.core_view)
    assert (beside.victim.way, beside.victim.line) == (0, lines[0]), beside.victim

    holder.snp_held = True
    clean = env.io.issue(Op.CLEAN_INVALID, lines[3])
    while 5 not in env.driver.snp_head_since:
        await env.cycles(1)
    miss = env.io.issue(Op.READ_ONCE, lines[16])
    await miss.done.wait()
    held_for = env.cycle - env.driver.snp_head_since[5]
    holder.snp_held = False
    await clean.done.wait()
    await env.quiesce()
    assert clean.err == 0 and holder.state(lines[3]) == Priv.I
    env.log.info("the snoop waited %d cycles while the miss ran", held_for)

    env.ordered = True
    await env.run(16, Op.READ_ONCE, lines[17])
    for line in lines[16:18]:
        await env.run(16, Op.READ_ONCE, line)
    decisive = await env.run(16, Op.READ_ONCE, lines[18])
    victim = decisive.expected.victim
    assert (victim.way, victim.line) == (0, lines[16]), f"model victim way {victim.way}"
    await probe(env, [lines[1], lines[16]])


@cocotb.test()
async def test_random_tier_miss_parks_on_locked_ways(dut):
    """Secure mode. Cores 8 to 15 hold every way of a set, and a ReadUnique of each line from
    cores 0 to 7 waits on a snoop that its holder does not take, so every way is locked. A
    ReadOnce miss of the I/O agent falls to the random tier, finds no way it may take and
    waits until the snoops are taken. The order of these requests is free, so the model
    predicts no victim here; the coverage point RandomPark shows the park."""
    env = await setup(dut, seed=12, latency=FILL_LATENCY)
    await env.set_all_modes(secure=True)
    lines = env.lines_in_set(0, 20, 17)
    for index, line in enumerate(lines[:16]):
        await env.run(8 + index % 8, Op.READ_SHARED, line)

    holders = env.cores[8:16]
    for core in holders:
        core.snp_held = True
    uniques = [env.cores[index % 8].issue(Op.READ_UNIQUE, line)
               for index, line in enumerate(lines[:16])]
    await env.cycles(100)
    assert not any(txn.done.is_set() for txn in uniques), "a ReadUnique ended before its snoop"
    miss = env.io.issue(Op.READ_ONCE, lines[16], 1)
    await env.cycles(300)
    assert not miss.done.is_set(), "the miss took a way that a ReadUnique held locked"

    for core in holders:
        core.snp_held = False
    for txn in uniques + [miss]:
        await txn.done.wait()
    await env.quiesce()
    assert miss.response == "data", f"the miss was answered {miss.response}"

    # the random tier evicts a held line, so exactly one of the 16 has left every core
    gone = [line for line in lines[:16] if all(core.state(line) == Priv.I for core in env.cores)]
    assert len(gone) == 1, f"{len(gone)} of the set's lines left the cores: {[hex(l) for l in gone]}"

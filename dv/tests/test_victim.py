"""Victim choices checked one by one against the model: DRRIP, secure tiers, masks, LFSR."""

import cocotb

from tb.env import setup
from tb.messages import Op, Priv, Tier


async def probe(env, lines, agent=16):
    """ReadOnce every line: the model predicts which hit, so residency is checked too."""
    for line in lines:
        await env.run(agent, Op.READ_ONCE, line)


@cocotb.test()
async def test_drrip_follower_and_leaders(dut):
    env = await setup(dut, ordered=True, seed=5)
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
    env = await setup(dut, ordered=True, seed=6)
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
    env = await setup(dut, ordered=True, seed=7)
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
    env = await setup(dut, ordered=True, seed=8)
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
    env = await setup(dut, ordered=True, seed=9)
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
    env = await setup(dut, ordered=True, seed=10, private_capacity=64)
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

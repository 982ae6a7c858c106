"""Attack patterns from *How Sharp is SHARP?* at the ports, in DRRIP and in secure mode."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, SnpKind

VICTIM = 0
ATTACKERS = list(range(1, 16))
VICTIM_CLASS = 2
ATTACKER_CLASS = 1
# Victim choices made one request at a time do not depend on when memory answers
MEMORY_LATENCY = 20


async def configure(env, secure):
    await env.set_all_modes(secure=secure)
    env.counts.enable()
    await env.set_quota(ATTACKER_CLASS, 4)
    await env.set_quota(VICTIM_CLASS, 8)


def snoops_to(env, cores, lines, start):
    return [(core, line) for core, kind, line in env.scoreboard.snoop_log[start:]
            if kind == SnpKind.INVALIDATE and core in cores and line in lines]


async def evict_all(env, core, lines):
    for line in lines:
        if line in env.cores[core].lines:
            await env.evict(core, line)


async def prime_reprime_probe(env, secure, victim_accesses):
    """Section 3.3: prime the set from the attackers' private caches, drop the copies, let the
    victim run, then probe. Returns (victim back-invalidations, attacker misses in the probe)."""
    await configure(env, secure)
    await env.counts.write(regs.per_class(regs.XCORE_THRESH, ATTACKER_CLASS), 5)
    await env.counts.write(regs.IRQ_ENABLE, 0xFFFF)
    lines = env.lines_in_set(1, 44, 2 + 30 + victim_accesses)
    victim_lines, attack_lines, late_lines = lines[:2], lines[2:32], lines[32:]
    for line in victim_lines:
        await env.run(VICTIM, Op.READ_SHARED, line, VICTIM_CLASS)

    # prime: two lines per attacker, each held in its private cache
    start = len(env.scoreboard.snoop_log)
    for index, line in enumerate(attack_lines):
        await env.run(ATTACKERS[index % 15], Op.READ_SHARED, line, ATTACKER_CLASS)
    hit_victim = snoops_to(env, {VICTIM}, victim_lines, start)

    # reprime: the attackers drop their private copies, so their lines are unheld in the set
    for core in ATTACKERS:
        await evict_all(env, core, [line for line in attack_lines])

    # the victim works on new lines of the set
    resident = [line for line in attack_lines if env.model.entry(line) is not None]
    for line in late_lines:
        await env.run(VICTIM, Op.READ_SHARED, line, VICTIM_CLASS)

    # probe: the attackers read back what is left of their lines
    reads = env.scoreboard.counts["memory_reads"]
    for index, line in enumerate(resident):
        await env.run(ATTACKERS[index % 15], Op.READ_ONCE, line, ATTACKER_CLASS)
    misses = env.scoreboard.counts["memory_reads"] - reads
    return len(hit_victim), misses


async def check_alarm(env):
    """The attackers' priming evicts each other's held lines, which the cross-core count shows."""
    cross = await env.apb.read(regs.per_class(regs.XCORE_COUNT, ATTACKER_CLASS))
    random_count = await env.apb.read(regs.per_class(regs.RAND_COUNT, ATTACKER_CLASS))
    alarm = await env.apb.read(regs.XCORE_ALARM)
    status = (await env.apb.read(regs.IRQ_STATUS)) & 0xFFFF
    crossings = [agent for counter, cls, agent in env.counts.model.crossings if cls == ATTACKER_CLASS]
    assert cross >= 5 and alarm >> ATTACKER_CLASS & 1, \
        f"class {ATTACKER_CLASS}: cross-core count {cross}, alarm {alarm:#x}"
    assert crossings and status == 1 << crossings[0], \
        f"RegIrqStatus {status:#06x}, the crossing was core {crossings[:1]}"
    await env.cycles(2)
    assert int(env.dut.irq_core.value) == status
    return cross, random_count


@cocotb.test()
async def test_prime_reprime_probe_drrip(dut):
    env = await setup(dut, ordered=True, seed=41, private_capacity=64,
                      latency=MEMORY_LATENCY)
    hit_victim, misses = await prime_reprime_probe(env, False, 3)
    cross, random_count = await check_alarm(env)
    env.report("DRRIP Prime+Reprime+Probe: victim lines back-invalidated by the prime", hit_victim)
    env.report("DRRIP Prime+Reprime+Probe: attacker misses in the probe", misses)
    assert hit_victim >= 1, "the prime never evicted the victim's lines"
    assert random_count == 0


@cocotb.test()
async def test_prime_reprime_probe_secure(dut):
    env = await setup(dut, ordered=True, seed=42, private_capacity=64,
                      latency=MEMORY_LATENCY)
    quiet_victim, quiet_misses = await prime_reprime_probe(env, True, 0)
    cross, random_count = await check_alarm(env)
    await env.reset()
    await env.wait_credits()
    busy_victim, busy_misses = await prime_reprime_probe(env, True, 3)
    env.report("secure Prime+Reprime+Probe: victim lines back-invalidated by the prime",
               quiet_victim + busy_victim)
    env.report("secure Prime+Reprime+Probe: probe misses, victim idle / 3 accesses",
               f"{quiet_misses} / {busy_misses}")
    env.report("secure Prime+Reprime+Probe: class 1 cross-core and random-tier counts",
               f"{cross} / {random_count}")
    assert quiet_victim == busy_victim == 0, "a shielded victim line was evicted by the prime"
    assert random_count == 0, "the prime fell to the random tier"
    # the probe still sees the victim's accesses, because they evicted unheld lines
    assert quiet_misses == 0 and busy_misses >= 3, (quiet_misses, busy_misses)


async def prime_reprime_reprime(env, secure, held):
    """Section 4.1: the attackers fill the set with 16 held lines and count how many survive."""
    await configure(env, secure)
    lines = env.lines_in_set(3, 52, held + 16)
    victim_lines, attack_lines = lines[:held], lines[held:]
    for line in victim_lines:
        await env.run(VICTIM, Op.READ_SHARED, line, VICTIM_CLASS)
    start = len(env.scoreboard.snoop_log)
    for index, line in enumerate(attack_lines):
        await env.run(ATTACKERS[index % 15], Op.READ_SHARED, line, ATTACKER_CLASS)
    lost = {line for _, line in snoops_to(env, set(ATTACKERS), set(attack_lines), start)}
    hit_victim = snoops_to(env, {VICTIM}, set(victim_lines), start)
    await evict_all(env, VICTIM, victim_lines)
    for core in ATTACKERS:
        await evict_all(env, core, attack_lines)
    return 16 - len(lost), len(hit_victim)


@cocotb.test()
async def test_prime_reprime_reprime(dut):
    env = await setup(dut, ordered=True, seed=43, private_capacity=64,
                      latency=MEMORY_LATENCY)
    table = []
    for secure in (False, True):
        for held in (0, 2, 5):
            await env.reset()
            await env.wait_credits()
            kept, hit_victim = await prime_reprime_reprime(env, secure, held)
            table.append((secure, held, kept, hit_victim))
            mode = "secure" if secure else "DRRIP"
            env.report(f"{mode} Prime+Reprime+Reprime: attacker lines kept with {held} victim "
                       "lines held", kept)
            if secure:
                # the victim's shielded lines stay, so the count of survivors gives them away
                assert hit_victim == 0 and kept == 16 - held, (secure, held, kept, hit_victim)
            elif held:
                assert hit_victim >= 1, "the attackers never evicted the victim's lines"


@cocotb.test()
async def test_borrowed_class_unshields_victim(dut):
    """Attackers that send the victim's class push it past its quota, so its lines lose the shield."""
    env = await setup(dut, ordered=True, seed=44, private_capacity=64,
                      latency=MEMORY_LATENCY)
    await configure(env, True)
    lines = env.lines_in_set(2, 57, 6 + 15)
    victim_lines, attack_lines = lines[:6], lines[6:]
    for line in victim_lines:
        await env.run(VICTIM, Op.READ_SHARED, line, VICTIM_CLASS)
    start = len(env.scoreboard.snoop_log)
    for index, line in enumerate(attack_lines):
        await env.run(ATTACKERS[index % 15], Op.READ_SHARED, line, VICTIM_CLASS)
    hit_victim = snoops_to(env, {VICTIM}, set(victim_lines), start)
    cross = await env.apb.read(regs.per_class(regs.XCORE_COUNT, VICTIM_CLASS))
    random_count = await env.apb.read(regs.per_class(regs.RAND_COUNT, VICTIM_CLASS))
    caused = sum([await env.apb.read(regs.per_agent(regs.CAUSED_COUNT, core)) for core in ATTACKERS])
    env.report("victim lines back-invalidated by attackers using the victim's class", len(hit_victim))
    env.report("victim class cross-core / random-tier counts", f"{cross} / {random_count}")
    assert hit_victim, "the borrowed class did not unshield the victim's lines"
    assert random_count == 0, "the victim's lines went through the random tier"
    # the class counts are charged to the victim's class, the agent counts to the attackers
    assert caused == cross and await env.apb.read(regs.per_agent(regs.CAUSED_COUNT, VICTIM)) == 0


@cocotb.test()
async def test_threshold_aware_attacker(dut):
    """Section 6.1: staying one event below the threshold in every window never raises an alarm,
    while the attacker's RegCausedCount keeps the total."""
    env = await setup(dut, ordered=True, seed=45, private_capacity=64,
                      latency=MEMORY_LATENCY)
    await configure(env, True)
    await env.counts.write(regs.per_class(regs.XCORE_THRESH, ATTACKER_CLASS), 4)
    env.counts.enabled = False
    lines = env.lines_in_set(1, 23, 16 + 40)
    holders = [8 + index % 8 for index in range(16)]
    for line, core in zip(lines[:16], holders):
        await env.run(core, Op.READ_SHARED, line, 0)
    await env.apb.write(regs.WINDOW_LENGTH, 1999)
    attacker = 3
    spare = iter(lines[16:])
    for window in range(3):
        seq = await env.apb.read(regs.WINDOW_SEQ)
        while await env.apb.read(regs.WINDOW_SEQ) == seq:
            await env.cycles(20)
        for index in range(3):
            line = next(spare)
            txn = await env.run(attacker, Op.READ_ONCE, line, ATTACKER_CLASS)
            assert txn.expected.victim.cross_core
            await env.run(holders[index], Op.READ_SHARED, line, 0)
        assert await env.apb.read(regs.per_class(regs.XCORE_COUNT, ATTACKER_CLASS)) == 3
    assert await env.apb.read(regs.XCORE_ALARM) == 0
    assert (await env.apb.read(regs.IRQ_STATUS)) & 0xFFFF == 0
    caused = await env.apb.read(regs.per_agent(regs.CAUSED_COUNT, attacker))
    env.report("threshold-aware attacker: cross-core evictions over three windows, alarms",
               f"{caused}, 0")
    assert caused == 9

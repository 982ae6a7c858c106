"""Hand-worked checks of the reference model against the specification."""

import logging
from types import SimpleNamespace

import pytest

from tb import inject
from tb.address import AddressMap, slice_hash16
from tb.agents import Txn
from tb.memory import LineStore
from tb.messages import Err, Op, Priv, SnpKind, Tier
from tb.model import CoreView, LlcModel, apply_atomic, atomic_result
from tb.scoreboard import Scoreboard
from tb.victim import (PSEL_RESET, Replacement, SliceConfig, WayView, leader_kind,
                       lfsr_next)


def full_row(rrpv=0, core_valid=0, cls=0):
    return [WayView(valid=True, rrpv=rrpv, core_valid=core_valid, cls=cls) for _ in range(16)]


# LFSR
def test_lfsr_first_steps():
    assert lfsr_next(0xACE1) == 0x59C3
    assert lfsr_next(0x59C3) == 0xB387
    assert lfsr_next(0x0001) == 0x0002
    assert lfsr_next(0x8000) == 0x0001


def test_lfsr_is_maximal():
    value, seen = 0xACE1, 0
    while True:
        value = lfsr_next(value)
        seen += 1
        if value == 0xACE1:
            break
        assert value != 0
    assert seen == 65535


# Address split
def test_slice_hash_and_set():
    full = AddressMap(16, 2048)
    line = 0x12_3456_789A
    assert slice_hash16(line) == 0x1 ^ 0x2 ^ 0x3 ^ 0x4 ^ 0x5 ^ 0x6 ^ 0x7 ^ 0x8 ^ 0x9 ^ 0xA
    assert full.set_of(line) == (line >> 4) & 0x7FF
    assert full.tag_of(line) == line >> 15
    small = AddressMap(4, 256)
    hash16 = slice_hash16(line)
    assert small.slice_of(line) == (hash16 >> 2) ^ (hash16 & 3)
    assert small.set_of(line) == (line >> 2) & 0xFF
    assert small.tag_of(line) == line >> 10


def test_line_of_round_trip():
    small = AddressMap(4, 256)
    for slice_index in range(4):
        for line in small.lines_in_set(slice_index, 37, 20):
            assert small.slice_of(line) == slice_index
            assert small.set_of(line) == 37


# Leader sets
def test_leader_sets_full_size():
    srrip = [s for s in range(2048) if leader_kind(s, 11) == "srrip"]
    brrip = [s for s in range(2048) if leader_kind(s, 11) == "brrip"]
    assert len(srrip) == 32 and len(brrip) == 32
    assert srrip[:3] == [0, 65, 130]
    assert brrip[:3] == [63, 126, 189]
    assert srrip[-1] == 31 * 64 + 31 and brrip[-1] == 31 * 64 + 32


def test_leader_sets_reduced():
    assert [s for s in range(256) if leader_kind(s, 8) == "srrip"] == [0, 65, 130, 195]
    assert [s for s in range(256) if leader_kind(s, 8) == "brrip"] == [63, 126, 189, 252]


# DRRIP
def test_drrip_ages_and_inserts():
    repl = Replacement(11)
    ways = full_row(rrpv=0)
    ways[5].rrpv = 1
    choice = repl.choose(ways, 0, 0, 0, 1, SliceConfig())
    assert (choice.park, choice.way, choice.tier) == (False, 5, Tier.UNHELD)
    # max RRPV 1, so every valid way gets 2 more, then the fill takes the
    # follower insertion: PSEL 512 means BRRIP, first BRRIP insertion is at 2
    assert choice.rrpv_after == [2] * 5 + [2] + [2] * 10
    assert repl.brrip_count == 1
    choice = repl.choose(full_row(rrpv=3), 0, 0, 0, 1, SliceConfig())
    assert choice.way == 0 and choice.insert_rrpv == 3


def test_drrip_lowest_way_on_ties_and_invalid_first():
    repl = Replacement(11)
    ways = full_row(rrpv=2)
    ways[9].rrpv = 3
    ways[12].rrpv = 3
    assert repl.choose(ways, 0, 0, 0, 1, SliceConfig()).way == 9
    ways[14] = WayView()
    choice = repl.choose(ways, 0, 0, 0, 1, SliceConfig())
    assert (choice.way, choice.tier) == (14, Tier.INVALID)
    assert choice.rrpv_after[9] == 3 and choice.rrpv_after[0] == 2


def test_brrip_one_in_32_at_rrpv_2():
    repl = Replacement(11)
    inserts = [repl.insertion_rrpv(1, True) for _ in range(64)]
    assert inserts[0] == 2 and inserts[32] == 2
    assert inserts.count(2) == 2 and inserts.count(3) == 62


def test_psel_leaders_and_followers():
    repl = Replacement(11)
    assert repl.psel == PSEL_RESET
    repl.choose(full_row(), 0, 0, 0, 0, SliceConfig())   # SRRIP leader
    assert repl.psel == 513
    repl.choose(full_row(), 0, 0, 0, 63, SliceConfig())  # BRRIP leader
    repl.choose(full_row(), 0, 0, 0, 63, SliceConfig())
    assert repl.psel == 511
    # followers now use SRRIP (bit 9 clear), inserting at 2
    assert repl.insertion_rrpv(1, False) == 2
    repl.psel = 1023
    repl.update_psel(0)
    assert repl.psel == 1023
    repl.psel = 0
    repl.update_psel(63)
    assert repl.psel == 0


def test_leader_policies_ignore_psel():
    repl = Replacement(11)
    repl.psel = 1023
    assert repl.insertion_rrpv(0, False) == 2          # SRRIP leader
    repl.psel = 0
    repl.brrip_count = 5
    assert repl.insertion_rrpv(63, False) == 3         # BRRIP leader


# Secure tiers
def secure(quota=None, masks=None):
    config = SliceConfig(secure=True)
    if quota:
        for cls, value in quota.items():
            config.quota[cls] = value
    if masks:
        config.masks_on = True
        for cls, value in masks.items():
            config.way_mask[cls] = value
    return config


def test_secure_prefers_unheld_then_own_then_random():
    repl = Replacement(11)
    ways = full_row(rrpv=0, core_valid=1 << 3, cls=1)
    ways[7] = WayView(valid=True, rrpv=0, core_valid=0)
    choice = repl.choose(ways, 0, 0, 0, 1, secure())
    assert (choice.way, choice.tier) == (7, Tier.UNHELD)

    ways[7] = WayView(valid=True, rrpv=1, core_valid=1 << 0, cls=0)
    choice = repl.choose(ways, 0, 0, 0, 1, secure())
    assert (choice.way, choice.tier) == (7, Tier.OWN)

    ways[7] = WayView(valid=True, rrpv=1, core_valid=1 << 5, cls=0)
    lfsr = repl.lfsr
    choice = repl.choose(ways, 0, 0, 0, 1, secure())
    assert (choice.way, choice.tier) == (lfsr & 0xF, Tier.RANDOM)
    assert repl.lfsr == lfsr_next(lfsr)
    # the random tier does not age
    assert choice.rrpv_after[7] == 1


def test_random_tier_skips_locked_and_parks_without_stepping():
    repl = Replacement(11)
    ways = full_row(core_valid=1 << 4, cls=2)
    assert repl.lfsr & 0xF == 1
    choice = repl.choose(ways, 0b110, 0, 0, 1, secure())
    assert (choice.park, choice.way) == (False, 3)
    assert repl.lfsr == 0x59C3
    choice = repl.choose(ways, 0xFFFF, 0, 0, 1, secure())
    assert (choice.park, choice.way, choice.tier) == (True, 3, Tier.RANDOM)
    assert repl.lfsr == 0x59C3


def test_shield_quota():
    repl = Replacement(11)
    ways = full_row(core_valid=1 << 9, cls=4)
    for way in range(5):
        ways[way] = WayView(valid=True, rrpv=0, core_valid=1 << 2, cls=1)
    ways[3].rrpv = 2
    # five class-1 lines against a quota of 4: all five unshielded
    choice = repl.choose(ways, 0, 0, 0, 1, secure(quota={1: 4}))
    assert (choice.way, choice.tier) == (3, Tier.UNHELD)
    # quota 5: shielded, so the random tier
    repl = Replacement(11)
    choice = repl.choose(ways, 0, 0, 0, 1, secure(quota={1: 5}))
    assert choice.tier == Tier.RANDOM


def test_locked_tier_parks_behind_order_way():
    repl = Replacement(11)
    ways = full_row(rrpv=1, core_valid=1 << 2, cls=1)
    ways[6] = WayView(valid=True, rrpv=3, core_valid=0)
    ways[10] = WayView(valid=True, rrpv=2, core_valid=0)
    choice = repl.choose(ways, 1 << 6, 0, 0, 1, secure())
    assert (choice.park, choice.way) == (False, 10)
    # aging uses the highest RRPV among members, locked ones included
    assert choice.rrpv_after[0] == 1
    choice = repl.choose(ways, (1 << 6) | (1 << 10), 0, 0, 1, secure())
    assert (choice.park, choice.way, choice.tier) == (True, 6, Tier.UNHELD)


def test_masks_restrict_every_tier():
    repl = Replacement(11)
    ways = full_row(rrpv=3)
    ways[1] = WayView()
    config = secure(masks={2: 0x00F0})
    choice = repl.choose(ways, 0, 0, 2, 1, config)
    assert choice.way == 4 and choice.tier == Tier.UNHELD
    drrip = SliceConfig(masks_on=True)
    drrip.way_mask[2] = 0x00F0
    assert repl.choose(ways, 0, 0, 2, 1, drrip).way == 4


def test_io_agent_has_no_own_tier():
    repl = Replacement(11)
    ways = full_row(core_valid=1 << 0)
    choice = repl.choose(ways, 0, 16, 0, 1, secure())
    assert choice.tier == Tier.RANDOM


# Directory decisions
def test_directory_read_flows():
    model = LlcModel(4, 256)
    line = model.map.line_of(1, 10, 3)
    first = model.access(0, Op.READ_SHARED, line, cls=1)
    assert not first.hit and first.mem_read == line and first.grant == Priv.S
    second = model.access(1, Op.READ_SHARED, line)
    assert second.hit and second.snoops == [] and model.entry(line).core_valid == 0b11
    third = model.access(2, Op.READ_UNIQUE, line)
    assert sorted(third.snoops) == [(0, SnpKind.INVALIDATE, line), (1, SnpKind.INVALIDATE, line)]
    assert model.entry(line).owner == 2
    holder = lambda core, l: CoreView(state=Priv.M if core == 2 else Priv.I)
    fourth = model.access(3, Op.READ_SHARED, line, cores=holder)
    assert fourth.snoops == [(2, SnpKind.SHARED, line)]
    entry = model.entry(line)
    assert entry.dirty and entry.owner is None and entry.core_valid == 0b1100


def test_directory_upgrade_and_evictions():
    model = LlcModel(4, 256)
    line = model.map.line_of(0, 3, 1)
    model.access(0, Op.READ_SHARED, line)
    model.access(1, Op.READ_SHARED, line)
    up = model.access(0, Op.CLEAN_UNIQUE, line)
    assert up.response == "comp_state" and up.grant == Priv.E
    assert up.snoops == [(1, SnpKind.INVALIDATE, line)]
    lost = model.access(1, Op.CLEAN_UNIQUE, line)
    assert lost.response == "data" and lost.grant == Priv.E
    assert lost.snoops == [(0, SnpKind.INVALIDATE, line)]
    assert model.access(0, Op.WRITE_BACK_DIRTY, line).response == "comp"
    assert model.access(1, Op.WRITE_BACK_DIRTY, line).response == "dbid"
    entry = model.entry(line)
    assert entry.dirty and entry.core_valid == 0 and entry.owner is None
    assert model.access(1, Op.EVICT_CLEAN, line).response == "comp"


def test_victim_back_invalidation_and_writeback():
    model = LlcModel(4, 256)
    lines = model.map.lines_in_set(2, 7, 17)
    for core, line in enumerate(lines[:16]):
        model.access(core, Op.READ_UNIQUE, line)
    holder = lambda core, l: CoreView(state=Priv.M)
    miss = model.access(0, Op.READ_SHARED, lines[16], cores=holder)
    assert miss.victim is not None and miss.victim.dirty
    assert miss.snoops == [(miss.victim.way, SnpKind.INVALIDATE, lines[miss.victim.way])]
    assert miss.mem_writes == [lines[miss.victim.way]]


@pytest.mark.parametrize("agent, op, fields", [
    (0, Op.ATOMIC, dict(atomic_op=7)),
    (0, Op.ATOMIC, dict(atomic_size=1, offset=4)),
    (0, Op.ATOMIC, dict(offset=2)),
    (3, Op.WRITE_STASH, {}),
    (16, Op.READ_UNIQUE, {}),
])
def test_illegal_requests_change_nothing(agent, op, fields):
    model = LlcModel(4, 256)
    outcome = model.access(agent, op, 0x1234, **fields)
    assert outcome.err == Err.PROTOCOL and outcome.response == "comp"
    assert model.entry(0x1234) is None and not outcome.snoops and outcome.mem_read is None


# atomic ALU
@pytest.mark.parametrize("op, size, old, operand, compare, new", [
    (0, 0, 0xFFFF_FFFF, 2, 0, 1),
    (0, 1, 0xFFFF_FFFF, 2, 0, 0x1_0000_0001),
    (1, 0, 7, 9, 0, 9),
    (2, 1, 5, 6, 5, 6),
    (2, 1, 5, 6, 4, 5),
    (3, 0, 0xFFFF_FFFE, 3, 0, 3),
    (3, 1, 0x7FFF_FFFF_FFFF_FFFF, 0x8000_0000_0000_0000, 0, 0x7FFF_FFFF_FFFF_FFFF),
    (4, 0, 5, 0xFFFF_FFFE, 0, 0xFFFF_FFFE),
    (4, 1, 0xFFFF_FFFF_FFFF_FFFF, 1, 0, 0xFFFF_FFFF_FFFF_FFFF),
    (5, 0, 0xFFFF_FFFE, 3, 0, 0xFFFF_FFFE),
    (6, 0, 0xFFFF_FFFE, 3, 0, 3),
    (6, 1, 0x8000_0000_0000_0000, 0x7FFF_FFFF_FFFF_FFFF, 0, 0x7FFF_FFFF_FFFF_FFFF),
])
def test_atomic_operations(op, size, old, operand, compare, new):
    assert atomic_result(op, size, old, operand, compare) == new


def test_atomic_changes_only_its_bytes():
    line = bytes(range(64))
    old, after = apply_atomic(line, 0x24, 4, 0, 0xFFFF_FFFE)
    assert old == 0x27262524
    assert after[0x24:0x28] == bytes([0xFE, 0xFF, 0xFF, 0xFF])
    assert after[:0x24] == line[:0x24] and after[0x28:] == line[0x28:]


# flows of the request types built last
def test_atomic_hit_invalidates_every_holder_and_dirties():
    model = LlcModel(4, 256)
    line = 0x4321
    model.access(2, Op.READ_SHARED, line)
    model.access(5, Op.READ_SHARED, line)
    outcome = model.access(2, Op.ATOMIC, line)
    assert outcome.response == "atomic" and outcome.hit and outcome.mem_read is None
    assert sorted(outcome.snoops) == [(2, SnpKind.INVALIDATE, line), (5, SnpKind.INVALIDATE, line)]
    entry = model.entry(line)
    assert entry.dirty and entry.core_valid == 0 and entry.owner is None


def test_atomic_miss_reads_memory_and_read_error_installs_nothing():
    model = LlcModel(4, 256)
    miss = model.access(16, Op.ATOMIC, 0x99, cls=3)
    assert miss.mem_read == 0x99 and model.entry(0x99).dirty and model.entry(0x99).cls == 3
    failed = model.access(1, Op.ATOMIC, 0x98, read_fails=True)
    assert failed.err == Err.DATA and failed.response == "atomic" and model.entry(0x98) is None


def test_write_stash_hit_and_accept():
    model = LlcModel(4, 256)
    line = 0x77
    model.access(4, Op.READ_UNIQUE, line)
    holder = lambda core, l: CoreView(state=Priv.M)
    outcome = model.access(16, Op.WRITE_STASH, line, cls=2, cores=holder, stash_target=9)
    assert outcome.response == "comp" and outcome.mem_read is None and not outcome.mem_writes
    assert outcome.snoops == [(4, SnpKind.INVALIDATE, line), (9, SnpKind.STASH, line)]
    entry = model.entry(line)
    assert entry.dirty and entry.core_valid == 0 and entry.cls == 2
    model.stash_answer(line, 9, True)
    assert entry.core_valid == 1 << 9 and entry.owner == 9 and entry.dirty


def test_lapsed_stash_accept_leaves_no_holder():
    model = LlcModel(4, 256)
    line = 0x78
    model.access(16, Op.WRITE_STASH, line, stash_target=5)
    model.stash_answer(line, 5, True)
    model.stash_lapsed(line, 5)
    entry = model.entry(line)
    assert entry.core_valid == 0 and entry.owner is None and entry.dirty
    model.access(3, Op.READ_SHARED, line)
    model.stash_lapsed(line, 5)
    assert entry.core_valid == 1 << 3 and entry.owner is None


def test_write_stash_miss_uses_way_mask_with_masks_off():
    model = LlcModel(4, 256)
    model.set_way_mask(1, 0x0100)
    outcome = model.access(16, Op.WRITE_STASH, 0x55, cls=1, stash_target=0)
    assert outcome.way == 8 and outcome.mem_read is None and model.entry(0x55).dirty


def test_clean_shared_cases():
    model = LlcModel(4, 256)
    line = 0x31
    assert model.access(3, Op.CLEAN_SHARED, line).mem_writes == []
    model.access(3, Op.READ_UNIQUE, line)
    modified = lambda core, l: CoreView(state=Priv.M)
    outcome = model.access(7, Op.CLEAN_SHARED, line, cores=modified)
    assert outcome.snoops == [(3, SnpKind.SHARED, line)] and outcome.mem_writes == [line]
    entry = model.entry(line)
    assert not entry.dirty and entry.owner is None and entry.core_valid == 1 << 3
    again = model.access(7, Op.CLEAN_SHARED, line)
    assert again.mem_writes == [] and not again.snoops


def test_clean_shared_write_error_keeps_dirty():
    model = LlcModel(4, 256)
    line = 0x32
    model.access(3, Op.READ_UNIQUE, line)
    modified = lambda core, l: CoreView(state=Priv.M)
    outcome = model.access(3, Op.CLEAN_SHARED, line, cores=modified, write_fails=True)
    assert outcome.err == Err.WRITE and model.entry(line).dirty


def test_clean_invalid_removes_the_line():
    model = LlcModel(4, 256)
    line = 0x33
    model.access(1, Op.READ_SHARED, line)
    model.access(2, Op.READ_SHARED, line)
    outcome = model.access(1, Op.CLEAN_INVALID, line)
    assert sorted(outcome.snoops) == [(1, SnpKind.INVALIDATE, line), (2, SnpKind.INVALIDATE, line)]
    assert outcome.mem_writes == [] and model.entry(line) is None


def test_lfsr_sequence_from_reset_seed():
    values = [0xACE1]
    for _ in range(5):
        values.append(lfsr_next(values[-1]))
    assert values == [0xACE1, 0x59C3, 0xB387, 0x670F, 0xCE1E, 0x9C3C]


def test_worked_example_secure_tier_2():
    """Secure miss in follower set 1574, PSEL 600, BRRIP counter 7, core 2 class 1."""
    repl = Replacement(11)
    repl.psel = 600
    repl.brrip_count = 7
    ways = [
        WayView(True, 1, 1 << 5, 3),
        WayView(True, 2, 1 << 6, 3),
        WayView(True, 2, 1 << 7, 3),
        WayView(True, 1, 0, 0),
        WayView(True, 3, 1 << 2, 1),
        WayView(True, 3, (1 << 2) | (1 << 9), 1),
    ]
    for way, rrpv in zip(range(6, 16), [0, 1, 2, 3, 0, 1, 2, 3, 1, 2]):
        ways.append(WayView(True, rrpv, 1 << (9 + (way - 6) % 6), 0))
    choice = repl.choose(ways, 1 << 1, 2, 1, 1574, secure(quota={1: 4, 3: 2}))
    assert (choice.park, choice.way, choice.tier) == (False, 2, Tier.UNHELD)
    assert choice.insert_rrpv == 3 and repl.brrip_count == 8 and repl.psel == 600
    assert choice.rrpv_after == [2, 3, 3, 2, 3, 3, 1, 2, 3, 3, 1, 2, 3, 3, 2, 3]


def test_worked_example_random_tier():
    repl = Replacement(11)
    repl.lfsr = 0x59C3
    ways = [WayView(True, 0, 1 << 12, 0) for _ in range(16)]
    for way, core in zip(range(4, 8), range(8, 12)):
        ways[way] = WayView(True, 0, 1 << core, 0)
    config = secure(masks={1: 0x00F0})
    choice = repl.choose(ways, 1 << 4, 2, 1, 1574, config)
    assert (choice.way, choice.tier) == (5, Tier.RANDOM)
    assert repl.lfsr == 0xB387
    assert choice.rrpv_after[:5] + choice.rrpv_after[6:] == [0] * 15
    repl.lfsr = 0x59C3
    choice = repl.choose(ways, 0xF0, 2, 1, 1574, config)
    assert (choice.park, choice.way) == (True, 4) and repl.lfsr == 0x59C3


def test_hits_of_every_kind_set_rrpv_zero():
    model = LlcModel(4, 256)
    lines = model.map.lines_in_set(0, 5, 2)
    model.access(0, Op.READ_UNIQUE, lines[0])
    model.access(1, Op.READ_SHARED, lines[1])
    for op, agent, line in ((Op.EVICT_CLEAN, 1, lines[1]), (Op.WRITE_BACK_DIRTY, 3, lines[0])):
        model.entry(line).rrpv = 3
        model.access(agent, op, line)
        assert model.entry(line).rrpv == 0
    model.entry(lines[0]).rrpv = 2
    model.access(0, Op.ATOMIC, lines[0], atomic_op=7)
    assert model.entry(lines[0]).rrpv == 2
    model.access(0, Op.ATOMIC, lines[0])
    assert model.entry(lines[0]).rrpv == 0
    model.entry(lines[0]).rrpv = 2
    model.access(0, Op.CLEAN_SHARED, lines[0])
    assert model.entry(lines[0]).rrpv == 2



def follower_set_with_two_old_ways(model, lines):
    """Ways 0 to 15 of follower set 5 in slice 0, all at RRPV 0 but ways 3 and 9 at 3."""
    for line in lines[:16]:
        model.access(16, Op.READ_ONCE, line)
    for way, line in enumerate(lines[:16]):
        if way not in (3, 9):
            model.access(16, Op.READ_ONCE, line)
    rrpv = [entry.rrpv for entry in model.slices[0].row(5)]
    assert rrpv == [0, 0, 0, 3, 0, 0, 0, 0, 0, 3, 0, 0, 0, 0, 0, 0]
    return rrpv


def test_clean_shared_hit_keeps_the_next_victim():
    model = LlcModel(4, 256)
    lines = model.map.lines_in_set(0, 5, 17)
    before = follower_set_with_two_old_ways(model, lines)
    model.access(16, Op.CLEAN_SHARED, lines[3])
    assert [entry.rrpv for entry in model.slices[0].row(5)] == before
    outcome = model.access(16, Op.READ_ONCE, lines[16])
    assert (outcome.victim.way, outcome.victim.line) == (3, lines[3])


def test_clean_invalid_hit_leaves_the_other_ways():
    model = LlcModel(4, 256)
    lines = model.map.lines_in_set(0, 5, 17)
    before = follower_set_with_two_old_ways(model, lines)
    model.access(16, Op.CLEAN_INVALID, lines[3])
    row = model.slices[0].row(5)
    assert row[3] is None
    assert [row[way].rrpv for way in range(16) if way != 3] == before[:3] + before[4:]


def test_miss_beside_a_locked_clean_invalid():
    """A CleanInvalid hit holds way 3 at RRPV 3 while a miss in the set picks among the others
    at 0. The locked way's RRPV still sets the aging, so the set does not age."""
    model = LlcModel(4, 256)
    lines = model.map.lines_in_set(0, 5, 17)
    for line in lines[:16]:
        model.access(16, Op.READ_ONCE, line)
    for way, line in enumerate(lines[:16]):
        if way != 3:
            model.access(16, Op.READ_ONCE, line)
    outcome = model.access(16, Op.READ_ONCE, lines[16], locked=1 << 3)
    assert (outcome.victim.way, outcome.victim.line) == (0, lines[0])
    model.access(16, Op.CLEAN_INVALID, lines[3])
    after = [entry.rrpv if entry is not None else None for entry in model.slices[0].row(5)]
    assert after == [3, 0, 0, None] + [0] * 12


# scoreboard records of writes the ports do not show
def scoreboard_alone():
    memory = SimpleNamespace(store=LineStore(), read_errors=set(), write_errors=set())
    env = SimpleNamespace(cycle=0, memory=memory, log=logging.getLogger("test_model"),
                          ordered=False, cores=[])
    return Scoreboard(env)


def atomic_txn(agent, line, **fields):
    return Txn(agent=agent, op=Op.ATOMIC, line=line, **fields)


def test_pending_atomic_resolves_from_a_copy_or_its_old_value():
    board = scoreboard_alone()
    line = 5
    base = board.current(line)
    first = atomic_txn(1, line, atomic_op=0, atomic_size=0, offset=4, operand=7)
    second = atomic_txn(2, line, atomic_op=1, atomic_size=0, offset=8, operand=0x99)
    board.atomic_sent(first)
    board.atomic_sent(second)
    assert board.matches(line, base)
    old, after = apply_atomic(base, 4, 0, 0, 7)
    assert board.matches(line, after) and first.pending_write["resolved"]
    assert not board.matches(line, base), "a copy older than a write it has seen"
    for txn, value in ((first, old), (second, int.from_bytes(after[8:12], "little"))):
        txn.response, txn.data_word, txn.beat_state = "atomic", value, {0: Priv.I}
        board.atomic_done(txn)
    assert board.current(line)[8:12] == (0x99).to_bytes(4, "little")
    assert line not in board.pending


def test_pending_atomic_with_a_wrong_old_value_fails():
    board = scoreboard_alone()
    txn = atomic_txn(3, 6, atomic_op=0, atomic_size=1, offset=16, operand=1)
    board.atomic_sent(txn)
    txn.response, txn.data_word, txn.beat_state = "atomic", 12345, {0: Priv.I}
    with pytest.raises(AssertionError):
        board.atomic_done(txn)


def test_pending_stash_is_either_version_until_seen():
    board = scoreboard_alone()
    stash = Txn(agent=16, op=Op.WRITE_STASH, line=9)
    data = board.stash_written(stash)
    before = board.current(9)
    assert board.matches(9, before)
    assert board.matches(9, data) and board.current(9) == data
    assert not board.matches(9, before)


def refused_stash(beat_state=Priv.I, beat_err=Err.PROTOCOL, data=0, txn_id=0):
    txn = Txn(agent=4, op=Op.WRITE_STASH, line=0x31, txn_id=-1)
    for beat in range(2):
        txn.beats[beat] = data
        txn.beat_state[beat] = beat_state
        txn.beat_err[beat] = beat_err
        txn.stash_txn_ids.append(txn_id)
    return txn


def test_late_stash_accept_answer_checked():
    board = scoreboard_alone()
    board.stash_refused(4, refused_stash())
    for wrong in (dict(beat_state=Priv.E), dict(beat_err=Err.NONE), dict(data=1 << 200),
                  dict(txn_id=3)):
        with pytest.raises(AssertionError):
            board.stash_refused(4, refused_stash(**wrong))


# injected errors
def test_injected_data_bits_hand_worked():
    zero = bytes(64)
    # the specification's example: BIT 5, WORD 1, BEAT 1 inverts bits 5 and 6 of byte 40
    stored = inject.stored_line(zero, inject.DATA_TWO, 5, word=1, beat=1)
    assert stored[40] == 0x60 and stored[:40] == zero[:40] and stored[41:] == zero[41:]
    # the last check bit wraps to data bit 0 of the same word
    stored = inject.stored_line(zero, inject.DATA_TWO, 71, word=2, beat=0)
    assert stored[16] == 0x01 and sum(stored) == 1
    assert inject.stored_line(zero, inject.DATA_TWO, 64, word=3, beat=1) == zero
    assert inject.stored_line(zero, inject.DATA_ONE, 63, word=3, beat=1)[63] == 0x80


def test_inject_register_and_tag_width():
    assert inject.register(2, inject.DATA_ONE, 64) == 0x4042
    assert inject.register(1, inject.DATA_TWO, 5, 1, 1) == 0x0005_0531
    assert inject.tag_code_bits(16, 2048) == 61
    assert inject.tag_code_bits(4, 256) == 67


def test_uncorrectable_beat_checked():
    board = scoreboard_alone()
    line = 0x77
    stored = inject.stored_line(board.current(line), inject.DATA_TWO, 9, word=0, beat=1)
    board.data_error_stored(line, stored, [1])

    def read(data, errors):
        txn = Txn(agent=16, op=Op.READ_ONCE, line=line)
        txn.data, txn.grant = data, Priv.I
        txn.beat_err = dict(enumerate(errors))
        txn.err = max(errors)
        return txn

    board.read_data(read(stored, [Err.NONE, Err.DATA]))
    for data, errors in ((board.current(line), [Err.NONE, Err.DATA]),
                         (stored, [Err.DATA, Err.NONE])):
        with pytest.raises(AssertionError):
            board.read_data(read(data, errors))
    with pytest.raises(AssertionError):
        board.memory_write(0, 0, line, board.current(line))
    board.memory_write(0, 0, line, stored)
    assert board.current(line) == stored

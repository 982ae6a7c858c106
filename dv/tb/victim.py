"""Victim selection of one slice: DRRIP with set dueling, secure tiers, masks and quotas."""

from dataclasses import dataclass, field
from typing import List, Optional

from .messages import Tier, WAYS

RRPV_MAX = 3
PSEL_BITS = 10
PSEL_RESET = 1 << (PSEL_BITS - 1)
BRRIP_PERIOD = 32
LFSR_RESET = 0xACE1
QUOTA_UNLIMITED = 16
ALL_WAYS = (1 << WAYS) - 1


def lfsr_next(value):
    feedback = ((value >> 15) ^ (value >> 13) ^ (value >> 12) ^ (value >> 10)) & 1
    return ((value << 1) & 0xFFFF) | feedback


def leader_kind(set_index, set_bits):
    """'srrip', 'brrip' or None for a follower set."""
    offset = set_index & 0x3F
    group = (set_index >> 6) & ((1 << max(set_bits - 6, 0)) - 1)
    if offset == group:
        return "srrip"
    if offset == 0x20 | (~group & 0x1F):
        return "brrip"
    return None


@dataclass
class WayView:
    """What victim selection sees of one way."""
    valid: bool = False
    rrpv: int = 0
    core_valid: int = 0
    cls: int = 0


@dataclass
class SliceConfig:
    secure: bool = False
    masks_on: bool = False
    way_mask: List[int] = field(default_factory=lambda: [ALL_WAYS] * 16)
    quota: List[int] = field(default_factory=lambda: [QUOTA_UNLIMITED] * 16)


@dataclass
class Choice:
    park: bool
    way: int
    tier: Tier
    insert_rrpv: Optional[int] = None
    rrpv_after: Optional[List[int]] = None


def _members(mask):
    return [way for way in range(WAYS) if mask >> way & 1]


class Replacement:
    """Per-slice state: PSEL, the BRRIP insertion counter and the LFSR."""

    def __init__(self, set_bits):
        self.set_bits = set_bits
        self.psel = PSEL_RESET
        self.brrip_count = 0
        self.lfsr = LFSR_RESET

    def load_seed(self, seed):
        self.lfsr = seed & 0xFFFF

    # classification
    @staticmethod
    def privately_held_counts(ways):
        counts = [0] * 16
        for view in ways:
            if view.valid and view.core_valid:
                counts[view.cls] += 1
        return counts

    @staticmethod
    def shielded(view, counts, quota):
        if not (view.valid and view.core_valid):
            return False
        limit = quota[view.cls]
        return limit >= QUOTA_UNLIMITED or counts[view.cls] <= limit

    def tiers(self, ways, agent, cls, config):
        """The tiers in order as (tier, member mask, uses DRRIP)."""
        allowed = config.way_mask[cls] if config.masks_on else ALL_WAYS
        invalid = valid = 0
        for way, view in enumerate(ways):
            if allowed >> way & 1:
                if view.valid:
                    valid |= 1 << way
                else:
                    invalid |= 1 << way
        order = [(Tier.INVALID, invalid, False)]
        if not config.secure:
            order.append((Tier.UNHELD, valid, True))
            return order
        counts = self.privately_held_counts(ways)
        unheld = own = 0
        for way in _members(valid):
            view = ways[way]
            if view.core_valid == 0 or not self.shielded(view, counts, config.quota):
                unheld |= 1 << way
            if agent < 16 and view.core_valid == 1 << agent:
                own |= 1 << way
        order += [(Tier.UNHELD, unheld, True), (Tier.OWN, own, True), (Tier.RANDOM, valid, False)]
        return order

    # choice
    @staticmethod
    def _drrip_pick(ways, mask):
        best = None
        for way in _members(mask):
            if best is None or ways[way].rrpv > ways[best].rrpv:
                best = way
        return best

    def _random_pick(self, mask, locked):
        start = self.lfsr & 0xF
        for step in range(WAYS):
            way = (start + step) % WAYS
            if mask >> way & 1 and not locked >> way & 1:
                return way
        return None

    def _random_park_way(self, mask):
        start = self.lfsr & 0xF
        for step in range(WAYS):
            way = (start + step) % WAYS
            if mask >> way & 1:
                return way
        return None

    def insertion_rrpv(self, set_index, commit):
        kind = leader_kind(set_index, self.set_bits)
        if kind is None:
            kind = "brrip" if self.psel >> (PSEL_BITS - 1) & 1 else "srrip"
        if kind == "srrip":
            return 2
        value = 2 if self.brrip_count == 0 else 3
        if commit:
            self.brrip_count = (self.brrip_count + 1) % BRRIP_PERIOD
        return value

    def update_psel(self, set_index):
        kind = leader_kind(set_index, self.set_bits)
        if kind == "srrip":
            self.psel = min(self.psel + 1, (1 << PSEL_BITS) - 1)
        elif kind == "brrip":
            self.psel = max(self.psel - 1, 0)

    def choose(self, ways, locked, agent, cls, set_index, config, commit=True):
        """Pick a victim for a miss, or park. With commit the slice state moves on."""
        for tier, members, drrip in self.tiers(ways, agent, cls, config):
            if not members:
                continue
            free = members & ~locked
            if not free:
                if tier == Tier.INVALID:
                    park_way = _members(members)[0]
                elif drrip:
                    park_way = self._drrip_pick(ways, members)
                else:
                    park_way = self._random_park_way(members)
                return Choice(park=True, way=park_way, tier=tier)
            rrpv = [view.rrpv for view in ways]
            if tier == Tier.INVALID:
                way = _members(free)[0]
            elif drrip:
                way = self._drrip_pick(ways, free)
                top = max(ways[member].rrpv for member in _members(members))
                for index, view in enumerate(ways):
                    if view.valid:
                        rrpv[index] = min(RRPV_MAX, view.rrpv + RRPV_MAX - top)
            else:
                way = self._random_pick(members, locked)
                if commit:
                    self.lfsr = lfsr_next(self.lfsr)
            insert = self.insertion_rrpv(set_index, commit)
            if commit:
                self.update_psel(set_index)
            rrpv[way] = insert
            return Choice(park=False, way=way, tier=tier, insert_rrpv=insert, rrpv_after=rrpv)
        raise AssertionError("no allowed way")

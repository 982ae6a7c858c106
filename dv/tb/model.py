"""Transaction-level model of the LLC: tags, directory and victim selection per slice."""

from dataclasses import dataclass, field, replace
from typing import Dict, List, Optional, Tuple

from .address import AddressMap
from .messages import Err, Op, Priv, SnpKind, Tier, WAYS
from .victim import Replacement, SliceConfig, WayView

UNSUPPORTED = set()
ALLOCATING = {Op.READ_SHARED, Op.READ_UNIQUE, Op.CLEAN_UNIQUE, Op.READ_ONCE}
# A lookup that hits sets the RRPV to 0, whether or not it changes the entry
PROMOTING = {Op.READ_SHARED, Op.READ_UNIQUE, Op.CLEAN_UNIQUE, Op.READ_ONCE, Op.EVICT_CLEAN,
             Op.WRITE_BACK_DIRTY, Op.ATOMIC, Op.WRITE_STASH}
CORE_ONLY = {Op.READ_SHARED, Op.READ_UNIQUE, Op.CLEAN_UNIQUE, Op.WRITE_BACK_DIRTY,
             Op.EVICT_CLEAN}

ATOMIC_ADD, ATOMIC_SWAP, ATOMIC_CAS, ATOMIC_SMAX, ATOMIC_SMIN, ATOMIC_UMAX, ATOMIC_UMIN = range(7)
ATOMIC_RESERVED = 7


def atomic_bytes(size):
    return 8 if size else 4


def atomic_legal(atomic_op, size, offset):
    return atomic_op != ATOMIC_RESERVED and offset % atomic_bytes(size) == 0


def atomic_result(atomic_op, size, old, operand, compare=0):
    """New memory value of one atomic, all values unsigned integers of the operation's width."""
    bits = 8 * atomic_bytes(size)
    mask = (1 << bits) - 1
    old, operand, compare = old & mask, operand & mask, compare & mask

    def signed(value):
        return value - (1 << bits) if value >> (bits - 1) else value

    if atomic_op == ATOMIC_ADD:
        return (old + operand) & mask
    if atomic_op == ATOMIC_SWAP:
        return operand
    if atomic_op == ATOMIC_CAS:
        return operand if old == compare else old
    if atomic_op == ATOMIC_SMAX:
        return old if signed(old) >= signed(operand) else operand
    if atomic_op == ATOMIC_SMIN:
        return old if signed(old) <= signed(operand) else operand
    if atomic_op == ATOMIC_UMAX:
        return max(old, operand)
    if atomic_op == ATOMIC_UMIN:
        return min(old, operand)
    raise ValueError(f"reserved atomic operation {atomic_op}")


def apply_atomic(data, offset, atomic_op, size, operand, compare=0):
    """(old value, new line) for an atomic on the line data at byte offset."""
    width = atomic_bytes(size)
    old = int.from_bytes(data[offset:offset + width], "little")
    new = atomic_result(atomic_op, size, old, operand, compare)
    return old, data[:offset] + new.to_bytes(width, "little") + data[offset + width:]


@dataclass
class Entry:
    line: int
    dirty: bool = False
    core_valid: int = 0
    owner: Optional[int] = None
    cls: int = 0
    rrpv: int = 0

    def view(self):
        return WayView(valid=True, rrpv=self.rrpv, core_valid=self.core_valid, cls=self.cls)


@dataclass
class CoreView:
    """What a private cache will answer to a snoop on one line."""
    state: Priv = Priv.I
    writeback_pending: bool = False
    evict_pending: bool = False

    def answer(self, kind):
        """(final state, data follows)."""
        if self.writeback_pending:
            return Priv.I, True
        if self.state == Priv.I:
            return Priv.I, False
        if kind == SnpKind.INVALIDATE:
            return Priv.I, self.state == Priv.M
        return Priv.S, self.state == Priv.M


@dataclass
class Victim:
    line: int
    way: int
    tier: Tier
    core_valid: int
    dirty: bool
    cross_core: bool


@dataclass
class Outcome:
    """Everything the ports should show for one request, in no particular order."""
    op: Op
    agent: int
    line: int
    slice_index: int
    set_index: int
    hit: bool = False
    way: Optional[int] = None
    victim: Optional[Victim] = None
    snoops: List[Tuple[int, SnpKind, int]] = field(default_factory=list)
    mem_read: Optional[int] = None
    mem_writes: List[int] = field(default_factory=list)
    response: str = "data"  # data, comp, dbid, comp_state, atomic
    grant: Priv = Priv.I
    err: Err = Err.NONE
    events: List[dict] = field(default_factory=list)
    stash_target: Optional[int] = None


def bit(core):
    return 1 << core


def cores_of(vector):
    return [core for core in range(16) if vector >> core & 1]


class SliceModel:
    def __init__(self, index, sets, set_bits):
        self.index = index
        self.sets: Dict[int, List[Optional[Entry]]] = {}
        self.replacement = Replacement(set_bits)
        self.config = SliceConfig()
        self.size = sets

    def row(self, set_index):
        return self.sets.setdefault(set_index, [None] * WAYS)

    def find(self, set_index, line):
        for way, entry in enumerate(self.row(set_index)):
            if entry is not None and entry.line == line:
                return way
        return None


class LlcModel:
    def __init__(self, num_slices=16, sets=2048):
        self.map = AddressMap(num_slices, sets)
        self.slices = [SliceModel(index, sets, self.map.set_bits) for index in range(num_slices)]

    # configuration
    def configure(self, slice_index=None, **settings):
        targets = self.slices if slice_index is None else [self.slices[slice_index]]
        for target in targets:
            for name, value in settings.items():
                setattr(target.config, name, value)

    def set_way_mask(self, cls, mask):
        for target in self.slices:
            target.config.way_mask[cls] = mask

    def set_quota(self, cls, quota):
        for target in self.slices:
            target.config.quota[cls] = quota

    def load_seed(self, slice_index, seed):
        self.slices[slice_index].replacement.load_seed(seed)

    # queries
    def locate(self, line):
        slice_model = self.slices[self.map.slice_of(line)]
        set_index = self.map.set_of(line)
        return slice_model, set_index, slice_model.find(set_index, line)

    def entry(self, line):
        slice_model, set_index, way = self.locate(line)
        return None if way is None else slice_model.row(set_index)[way]

    def resident_lines(self):
        for slice_model in self.slices:
            for row in slice_model.sets.values():
                for entry in row:
                    if entry is not None:
                        yield entry

    # one request, applied whole
    def access(self, agent, op, line, cls=0, cores=None, stash_target=0, atomic_op=0,
               atomic_size=0, offset=0, write_fails=False, read_fails=False, locked=0):
        """Apply one request. cores(core, line) gives the CoreView of a private cache.

        write_fails and read_fails stand for an SLVERR on the request's own memory write
        or read. locked gives the ways of the set that trackers hold at a miss's lookup.
        A WriteStash ends with its offer: stash_answer applies the target's reply.
        """
        if cores is None:
            cores = lambda core, line: CoreView()
        op = Op(op)
        slice_model, set_index, way = self.locate(line)
        outcome = Outcome(op=op, agent=agent, line=line, slice_index=slice_model.index,
                          set_index=set_index, hit=way is not None, way=way)
        requester = bit(agent) if agent < 16 else 0

        if op in UNSUPPORTED:
            outcome.response = "comp"
            outcome.err = Err.UNSUPPORTED
            return outcome

        # illegal requests change nothing
        illegal = ((agent >= 16 and op in CORE_ONLY) or (agent < 16 and op == Op.WRITE_STASH)
                   or (op == Op.ATOMIC and not atomic_legal(atomic_op, atomic_size, offset)))
        if illegal:
            outcome.response = "comp"
            outcome.err = Err.PROTOCOL
            return outcome

        row = slice_model.row(set_index)
        entry = row[way] if way is not None else None

        if op in (Op.CLEAN_SHARED, Op.CLEAN_INVALID):
            return self._clean(outcome, slice_model, set_index, entry, write_fails, cores)
        if op == Op.WRITE_STASH and entry is not None:
            for core in cores_of(entry.core_valid):
                cores(core, line).answer(SnpKind.INVALIDATE)
                outcome.snoops.append((core, SnpKind.INVALIDATE, line))
            entry.dirty = True
            entry.core_valid = 0
            entry.owner = None
            entry.cls = cls
            entry.rrpv = 0
            self._offer(outcome, stash_target)
            return outcome
        if op == Op.ATOMIC and entry is not None:
            for core in cores_of(entry.core_valid):
                _, data = cores(core, line).answer(SnpKind.INVALIDATE)
                outcome.snoops.append((core, SnpKind.INVALIDATE, line))
                entry.dirty |= data
            entry.core_valid = 0
            entry.owner = None
            entry.rrpv = 0
            entry.dirty = True
            outcome.response = "atomic"
            return outcome

        if op == Op.CLEAN_UNIQUE and entry is not None and entry.core_valid & requester:
            self._snoop_others(outcome, entry, agent, SnpKind.INVALIDATE, cores)
            entry.core_valid = requester
            entry.owner = agent
            entry.cls = cls
            entry.rrpv = 0
            outcome.response = "comp_state"
            outcome.grant = Priv.E
            return outcome
        if op == Op.CLEAN_UNIQUE:
            op = Op.READ_UNIQUE

        if op == Op.EVICT_CLEAN:
            outcome.response = "comp"
            if entry is not None:
                entry.core_valid &= ~requester
                if entry.owner == agent:
                    entry.owner = None
                entry.rrpv = 0
            return outcome

        if op == Op.WRITE_BACK_DIRTY:
            if entry is not None and entry.owner == agent:
                outcome.response = "dbid"
                entry.core_valid &= ~requester
                entry.owner = None
                entry.dirty = True
            else:
                outcome.response = "comp"
            if entry is not None:
                entry.rrpv = 0
            return outcome

        # reads
        outcome.response = "data"
        if entry is not None:
            if op in (Op.READ_SHARED, Op.READ_ONCE):
                if entry.owner is not None and entry.owner != agent:
                    owner = entry.owner
                    state, data = cores(owner, line).answer(SnpKind.SHARED)
                    outcome.snoops.append((owner, SnpKind.SHARED, line))
                    entry.dirty |= data
                    entry.owner = None
                    if state == Priv.I:
                        entry.core_valid &= ~bit(owner)
                if op == Op.READ_SHARED:
                    entry.core_valid |= requester
                    entry.cls = cls
                    outcome.grant = Priv.S
            else:
                self._snoop_others(outcome, entry, agent, SnpKind.INVALIDATE, cores)
                entry.core_valid = requester
                entry.owner = agent
                entry.cls = cls
                outcome.grant = Priv.E
            entry.rrpv = 0
            return outcome

        # miss
        ways = [slot.view() if slot is not None else WayView() for slot in row]
        config = slice_model.config
        if op == Op.WRITE_STASH:
            config = replace(config, masks_on=True)
        choice = slice_model.replacement.choose(ways, locked, agent, cls, set_index, config)
        assert not choice.park, "a parked miss is not modelled"
        victim_entry = row[choice.way]
        if victim_entry is not None:
            dirty = victim_entry.dirty
            for core in cores_of(victim_entry.core_valid):
                _, data = cores(core, victim_entry.line).answer(SnpKind.INVALIDATE)
                outcome.snoops.append((core, SnpKind.INVALIDATE, victim_entry.line))
                dirty |= data
            cross = bool(victim_entry.core_valid & ~requester)
            outcome.victim = Victim(line=victim_entry.line, way=choice.way, tier=choice.tier,
                                    core_valid=victim_entry.core_valid, dirty=dirty,
                                    cross_core=cross)
            if dirty:
                outcome.mem_writes.append(victim_entry.line)
            outcome.events.append(dict(tier=choice.tier, agent=agent, cls=cls,
                                       victim_core_valid=victim_entry.core_valid,
                                       cross_core=cross))
        for index, value in enumerate(choice.rrpv_after):
            if row[index] is not None:
                row[index].rrpv = value
        fill = Entry(line=line, cls=cls, rrpv=choice.insert_rrpv)
        if op == Op.READ_SHARED:
            fill.core_valid = requester
            outcome.grant = Priv.S
        elif op == Op.READ_UNIQUE:
            fill.core_valid = requester
            fill.owner = agent
            outcome.grant = Priv.E
        row[choice.way] = fill
        outcome.way = choice.way
        if op == Op.WRITE_STASH:
            fill.dirty = True
            self._offer(outcome, stash_target)
            return outcome
        outcome.mem_read = line
        if read_fails:
            # a failed fill installs nothing and leaves the way invalid
            row[choice.way] = None
        if op == Op.ATOMIC:
            fill.dirty = not read_fails
            outcome.response = "atomic"
            outcome.err = Err.DATA if read_fails else Err.NONE
        return outcome

    @staticmethod
    def _offer(outcome, target):
        outcome.response = "comp"
        outcome.snoops.append((target, SnpKind.STASH, outcome.line))
        outcome.stash_target = target

    def stash_answer(self, line, target, accepted):
        """The target's answer to SnpStash: on accept it owns the line, which stays Dirty."""
        entry = self.entry(line)
        if accepted and entry is not None:
            entry.core_valid = bit(target)
            entry.owner = target

    def stash_lapsed(self, line, target):
        """An accept that came after the offer had counted as declined: the target holds nothing."""
        entry = self.entry(line)
        if entry is not None and entry.owner == target:
            entry.core_valid &= ~bit(target)
            entry.owner = None

    def _clean(self, outcome, slice_model, set_index, entry, write_fails, cores):
        op = outcome.op
        outcome.response = "comp"
        if entry is None:
            return outcome
        dirty = entry.dirty
        if op == Op.CLEAN_SHARED:
            if entry.owner is not None:
                owner = entry.owner
                state, data = cores(owner, entry.line).answer(SnpKind.SHARED)
                outcome.snoops.append((owner, SnpKind.SHARED, entry.line))
                dirty |= data
                entry.owner = None
                if state == Priv.I:
                    entry.core_valid &= ~bit(owner)
        else:
            for core in cores_of(entry.core_valid):
                _, data = cores(core, entry.line).answer(SnpKind.INVALIDATE)
                outcome.snoops.append((core, SnpKind.INVALIDATE, entry.line))
                dirty |= data
            entry.core_valid = 0
            entry.owner = None
        if dirty:
            outcome.mem_writes.append(entry.line)
            if write_fails:
                outcome.err = Err.WRITE
        if op == Op.CLEAN_INVALID:
            slice_model.row(set_index)[outcome.way] = None
        else:
            entry.dirty = dirty and write_fails
        return outcome

    @staticmethod
    def _snoop_others(outcome, entry, agent, kind, cores):
        others = entry.core_valid & ~(bit(agent) if agent < 16 else 0)
        for core in cores_of(others):
            _, data = cores(core, entry.line).answer(kind)
            outcome.snoops.append((core, kind, entry.line))
            entry.dirty |= data

    def reset(self):
        for slice_model in self.slices:
            slice_model.sets.clear()
            slice_model.replacement = Replacement(self.map.set_bits)
            slice_model.config = SliceConfig()

"""Agent ports: the per-cycle port driver, private caches and the I/O agent."""

import random
from collections import deque
from dataclasses import dataclass, field
from typing import Dict, List, Optional

from cocotb.triggers import Event

from .messages import (REQ, WDAT, SRSP, RDAT, RSP, SNP, Op, Priv, Err, SrspKind, RspKind,
                       SnpKind, NUM_AGENTS, NUM_CORES, TXN_IDS, REQ_CREDITS,
                       WDAT_CREDITS, SRSP_CREDITS, beat_of, line_from_beats, snoop_handle)
from .model import atomic_legal

NEEDS_COMP_ACK = {Op.READ_SHARED, Op.READ_UNIQUE, Op.CLEAN_UNIQUE}
# accesses a core serves from a line it received by stash, once the data is in
SERVED_BY_STASH = {Op.READ_SHARED, Op.READ_UNIQUE, Op.CLEAN_UNIQUE, Op.READ_ONCE}
WORD_MASK = (1 << 64) - 1


class ProtocolError(AssertionError):
    pass


@dataclass
class Txn:
    agent: int
    op: Op
    line: int
    cls: int = 0
    txn_id: int = 0
    atomic_op: int = 0
    atomic_size: int = 0
    stash_target: int = 0
    offset: int = 0
    operand: int = 0
    compare: int = 0
    data_word: Optional[int] = None
    held: bool = False
    pending_write: Optional[dict] = None
    issue_cycle: int = 0
    accept_cycle: Optional[int] = None
    first_beat_cycle: Optional[int] = None
    done_cycle: Optional[int] = None
    beats: Dict[int, int] = field(default_factory=dict)
    beat_err: Dict[int, Err] = field(default_factory=dict)
    beat_state: Dict[int, Priv] = field(default_factory=dict)
    data: Optional[bytes] = None
    grant: Optional[Priv] = None
    err: Err = Err.NONE
    response: Optional[str] = None
    rsp_slice: int = 0
    rsp_handle: int = 0
    writeback_data: Optional[bytes] = None
    data_taken_by_snoop: bool = False
    dbid_received: bool = False
    expected: object = None
    core_id: Optional[int] = None
    stash_txn_ids: List[int] = field(default_factory=list)
    done: Event = field(default_factory=Event)

    def describe(self):
        return f"agent {self.agent} {self.op.name} line {self.line:#x} id {self.txn_id}"


class Agent:
    """One agent port: request, write data and, on cores, snoop response channels."""

    def __init__(self, env, index):
        self.env = env
        self.index = index
        self.is_core = index < NUM_CORES
        self.reseed(env.seed)
        self.req_queue = deque()
        self.wdat_queue = deque()
        self.srsp_queue = deque()
        self.req_credits = 0
        self.wdat_credits = 0
        self.srsp_credits = 0
        self.txns: Dict[int, Txn] = {}
        self.by_line: Dict[int, Txn] = {}
        self.free_ids = deque(range(TXN_IDS))
        self.rdat_open: Optional[Txn] = None
        self.first_req_credit = None
        self.comp_ack_delay = 0
        self.withhold_comp_ack = False
        self.delayed_srsp = []
        self.operand_delay = None
        self.delayed_wdat = []
        self.ready_probability = 1.0
        self.snp_held = False
        self.completed = 0
        self.on_complete = None
        self.listeners = []

    def reseed(self, seed):
        self.rng = random.Random(seed * 131 + self.index)

    # reset
    def reset(self):
        self.req_queue.clear()
        self.wdat_queue.clear()
        self.srsp_queue.clear()
        self.req_credits = self.wdat_credits = self.srsp_credits = 0
        for txn in self.txns.values():
            txn.err = Err.PROTOCOL
            txn.response = "reset"
            txn.done.set()
        self.txns.clear()
        self.by_line.clear()
        self.free_ids = deque(range(TXN_IDS))
        self.rdat_open = None
        self.first_req_credit = None
        self.delayed_srsp = []

    def notify(self, channel, fields):
        """Tell the test's listeners about a message, before the agent acts on it."""
        for listener in list(self.listeners):
            listener(self, channel, fields)

    # requests
    def outstanding(self):
        return len(self.txns)

    def busy(self, line):
        return line in self.by_line

    def issue(self, op, line, cls=0, **fields):
        op = Op(op)
        if line in self.by_line:
            raise ProtocolError(f"agent {self.index} already has a request for line {line:#x}")
        if not self.free_ids:
            raise ProtocolError(f"agent {self.index} ran out of transaction IDs")
        txn = Txn(agent=self.index, op=op, line=line, cls=cls, txn_id=self.free_ids.popleft(),
                  issue_cycle=self.env.cycle, **fields)
        self.txns[txn.txn_id] = txn
        self.by_line[line] = txn
        if self.stash_pending(line):
            txn.held = True
            return txn
        self.env.scoreboard.request_issued(txn)
        self.req_queue.append(txn)
        return txn

    def stash_pending(self, line):
        return False

    async def request(self, op, line, cls=0, **fields):
        txn = self.issue(op, line, cls, **fields)
        await txn.done.wait()
        return txn

    def _finish(self, txn):
        txn.done_cycle = self.env.cycle
        self.txns.pop(txn.txn_id, None)
        if self.by_line.get(txn.line) is txn:
            del self.by_line[txn.line]
        self.free_ids.append(txn.txn_id)
        self.completed += 1
        self.env.scoreboard.request_done(txn)
        txn.done.set()
        if self.on_complete is not None:
            self.on_complete(txn)

    def req_word(self, txn):
        core_id = txn.core_id if txn.core_id is not None else (self.index if self.is_core else 0)
        return REQ.pack(opcode=txn.op, addr=txn.line << 6 | txn.offset, core_id=core_id,
                        cls=txn.cls,
                        txn_id=txn.txn_id, atomic_op=txn.atomic_op,
                        atomic_size=txn.atomic_size, stash_target=txn.stash_target)

    # inbound messages
    def _txn_for(self, txn_id, channel):
        txn = self.txns.get(txn_id)
        if txn is None:
            raise ProtocolError(f"agent {self.index}: {channel} for unknown transaction {txn_id}")
        return txn

    def on_rdat(self, fields):
        if fields["stash"]:
            txn = self.stash_delivery(fields)
        else:
            txn = self._txn_for(fields["txn_id"], "RDAT")
        if txn.op == Op.ATOMIC and not fields["stash"]:
            self.atomic_data(txn, fields)
            return
        beat = fields["beat"]
        if self.rdat_open is not None and (self.rdat_open is not txn or beat != 1):
            raise ProtocolError(f"agent {self.index}: RDAT beat of another line between the beats "
                                f"of {self.rdat_open.describe()}")
        if beat in txn.beats:
            raise ProtocolError(f"agent {self.index}: duplicate RDAT beat {beat} for {txn.describe()}")
        if beat == 0 and fields["last"]:
            raise ProtocolError(f"{txn.describe()}: last set on beat 0")
        if beat == 1 and not fields["last"]:
            raise ProtocolError(f"{txn.describe()}: last clear on beat 1")
        if beat == 1 and 0 not in txn.beats:
            raise ProtocolError(f"{txn.describe()}: beat 1 before beat 0")
        if txn.first_beat_cycle is None:
            txn.first_beat_cycle = self.env.cycle
        txn.beats[beat] = fields["data"]
        txn.beat_err[beat] = Err(fields["err"])
        txn.beat_state[beat] = Priv(fields["state"])
        txn.err = Err(max(txn.beat_err.values()))
        txn.grant = Priv(fields["state"])
        txn.rsp_slice = fields["slice"]
        txn.rsp_handle = fields["handle"]
        self.rdat_open = txn if beat == 0 else None
        if beat == 1:
            txn.data = line_from_beats(txn.beats)
            txn.response = "data"
            if fields["stash"]:
                self.stash_installed(txn)
            else:
                self.data_complete(txn)

    def atomic_data(self, txn, fields):
        if self.rdat_open is not None:
            raise ProtocolError(f"agent {self.index}: atomic RDAT between the beats of "
                                f"{self.rdat_open.describe()}")
        if fields["beat"] != 0 or not fields["last"]:
            raise ProtocolError(f"{txn.describe()}: atomic RDAT with beat {fields['beat']} "
                                f"last {fields['last']}, expected one beat 0 marked last")
        if fields["data"] >> 64:
            raise ProtocolError(f"{txn.describe()}: atomic RDAT bits 255:64 not zero")
        txn.first_beat_cycle = self.env.cycle
        txn.beats[0] = fields["data"]
        txn.beat_err[0] = Err(fields["err"])
        txn.beat_state[0] = Priv(fields["state"])
        txn.err = Err(fields["err"])
        txn.grant = Priv(fields["state"])
        txn.data_word = fields["data"] & WORD_MASK
        txn.response = "atomic"
        self.env.scoreboard.atomic_done(txn)
        self._finish(txn)

    def atomic_operand(self, txn):
        """The WDAT beat of an atomic, with the bits it ignores filled with noise."""
        width = 64 if txn.atomic_size else 32
        mask = (1 << width) - 1
        noise = self.rng.getrandbits(256)
        keep = ~((mask) | (mask << 64)) & ((1 << 256) - 1)
        return (noise & keep) | (txn.operand & mask) | ((txn.compare & mask) << 64)

    def data_complete(self, txn):
        self.env.scoreboard.read_data(txn)
        # a read error still ends with CompAck, because the RDAT named a tracker
        if txn.op in NEEDS_COMP_ACK:
            self.send_comp_ack(txn)
        self._finish(txn)

    def send_comp_ack(self, txn):
        if self.withhold_comp_ack:
            return
        word = SRSP.pack(kind=SrspKind.COMP_ACK, slice=txn.rsp_slice, handle=txn.rsp_handle,
                         state=0, data_follows=0)
        if self.comp_ack_delay:
            self.delayed_srsp.append((self.env.cycle + self.comp_ack_delay, word))
        else:
            self.srsp_queue.append(word)

    def on_rsp(self, fields):
        txn = self._txn_for(fields["txn_id"], "RSP")
        kind = RspKind(fields["kind"])
        txn.err = Err(fields["err"])
        txn.rsp_slice = fields["slice"]
        txn.rsp_handle = fields["handle"]
        if kind == RspKind.DBID_RESP and txn.op == Op.WRITE_STASH:
            if txn.dbid_received:
                raise ProtocolError(f"{txn.describe()}: second DBIDResp")
            txn.dbid_received = True
            txn.writeback_data = self.env.scoreboard.stash_written(txn)
            for beat in range(2):
                self.wdat_queue.append(WDAT.pack(data=beat_of(txn.writeback_data, beat), beat=beat,
                                                 slice=fields["slice"], handle=fields["handle"]))
            return
        if kind == RspKind.DBID_RESP and txn.op == Op.ATOMIC:
            if not atomic_legal(txn.atomic_op, txn.atomic_size, txn.offset):
                raise ProtocolError(f"{txn.describe()}: DBIDResp for an illegal atomic (operation "
                                    f"{txn.atomic_op}, size {txn.atomic_size}, offset "
                                    f"{txn.offset}), expected Comp with ErrProtocol")
            if txn.dbid_received:
                raise ProtocolError(f"{txn.describe()}: second DBIDResp")
            txn.dbid_received = True
            operand = WDAT.pack(data=self.atomic_operand(txn), beat=0, slice=fields["slice"],
                                handle=fields["handle"])
            if self.operand_delay is None:
                self.wdat_queue.append(operand)
            else:
                self.delayed_wdat.append((self.env.cycle + self.operand_delay, operand))
            self.env.scoreboard.atomic_sent(txn)
            return
        if kind == RspKind.DBID_RESP:
            if txn.op != Op.WRITE_BACK_DIRTY:
                raise ProtocolError(f"{txn.describe()}: DBIDResp for an operation without data")
            if txn.data_taken_by_snoop:
                raise ProtocolError(f"{txn.describe()}: DBIDResp after a snoop took the data")
            txn.dbid_received = True
            txn.response = "dbid"
            for beat in range(2):
                self.wdat_queue.append(WDAT.pack(data=beat_of(txn.writeback_data, beat), beat=beat,
                                                 slice=fields["slice"], handle=fields["handle"]))
            self.env.scoreboard.writeback_sent(txn)
            self._finish(txn)
            return
        txn.grant = Priv(fields["state"])
        if txn.op == Op.CLEAN_UNIQUE and txn.err == Err.NONE:
            txn.response = "comp_state"
            self.env.scoreboard.read_data(txn)
            self.send_comp_ack(txn)
            self._finish(txn)
            return
        txn.response = "comp"
        if txn.op == Op.WRITE_STASH:
            if txn.err == Err.NONE and not txn.dbid_received:
                raise ProtocolError(f"{txn.describe()}: Comp without DBIDResp")
            self.env.scoreboard.stash_done(txn)
        if txn.op == Op.CLEAN_INVALID and txn.err == Err.WRITE:
            # the line left the cache and its write failed, so memory's copy is all there is
            self.env.scoreboard.accept_loss(txn.line)
        if (txn.op == Op.WRITE_BACK_DIRTY and txn.err == Err.NONE and not txn.data_taken_by_snoop
                and txn.writeback_data != self.env.memory.store.line(txn.line)):
            raise ProtocolError(f"{txn.describe()}: Comp without DBIDResp while the agent still "
                                "owns the only dirty copy")
        self._finish(txn)

    def on_snp(self, fields):
        raise ProtocolError(f"agent {self.index} has no snoop channel")

    def stash_delivery(self, fields):
        raise ProtocolError(f"agent {self.index} got stash data it never accepted")


class IoAgent(Agent):
    def __init__(self, env, index):
        super().__init__(env, index)
        self.offers_due = {}
        self.offers_early = set()

    def reset(self):
        super().reset()
        self.offers_due = {}
        self.offers_early = set()

    def offer_seen(self, line):
        """SnpStash reached the target, possibly before the Comp reached this port."""
        if self.offers_due.pop(line, None) is None:
            self.offers_early.add(line)

    def on_rsp(self, fields):
        txn = self.txns.get(fields["txn_id"])
        if (txn is not None and txn.op == Op.WRITE_STASH and fields["kind"] == RspKind.COMP
                and fields["err"] == Err.NONE):
            # the offer and the Comp reach their agents in either order
            if txn.line in self.offers_early:
                self.offers_early.discard(txn.line)
            else:
                self.offers_due[txn.line] = self.env.cycle
        super().on_rsp(fields)


class PrivateCache(Agent):
    """A core's private cache with MESI lines that answers snoops after a bounded delay."""

    def __init__(self, env, index, capacity=64, snoop_delay=(0, 8)):
        super().__init__(env, index)
        self.lines: Dict[int, List] = {}
        self.stash_txns = {}
        self.capacity = capacity
        self.snoop_delay = snoop_delay
        self.pending_snoops = []
        self.snoops_answered = 0
        self.stash_accept = 0.5
        self.keep_on_snp_shared = True
        self.store_after_unique = 0.0
        self.stash_offers = {}
        self.stash_delay = None
        self.stash_refusals = []
        self.installed = {}

    def reset(self):
        super().reset()
        self.lines.clear()
        self.pending_snoops.clear()
        self.stash_offers = {}
        self.stash_txns = {}
        self.stash_refusals = []
        self.installed = {}

    def stash_pending(self, line):
        return line in self.stash_offers.values()

    def release_held(self, line):
        """Requests held while a stash of the line was on its way: served here or sent now."""
        for txn in [txn for txn in self.txns.values() if txn.held and txn.line == line]:
            txn.held = False
            entry = self.lines.get(line)
            if entry is not None and txn.op in SERVED_BY_STASH:
                txn.data = entry[1]
                txn.grant = entry[0]
                txn.response = "local"
                self._finish(txn)
                continue
            self.env.scoreboard.request_issued(txn)
            self.req_queue.append(txn)

    def abandon_stash(self, line):
        """Give up an accepted offer whose data will never come (the slice timed out first)."""
        for key in [key for key, value in self.stash_offers.items() if value == line]:
            del self.stash_offers[key]
            self.stash_txns.pop(key, None)
        self.release_held(line)

    def state(self, line):
        entry = self.lines.get(line)
        return entry[0] if entry else Priv.I

    def holders_view(self, line):
        txn = self.by_line.get(line)
        return (self.state(line),
                txn is not None and txn.op == Op.WRITE_BACK_DIRTY and not txn.dbid_received
                and not txn.data_taken_by_snoop,
                txn is not None and txn.op == Op.EVICT_CLEAN)

    # local actions
    def store(self, line):
        entry = self.lines.get(line)
        if entry is None or entry[0] not in (Priv.E, Priv.M):
            raise ProtocolError(f"core {self.index} stores to line {line:#x} without ownership")
        entry[0] = Priv.M
        entry[1] = self.env.scoreboard.new_version(line, self.index)

    def evict(self, line):
        """EvictClean or WriteBackDirty for a held line; returns the transaction."""
        entry = self.lines.pop(line)
        if entry[0] == Priv.M:
            return self.issue(Op.WRITE_BACK_DIRTY, line, writeback_data=entry[1])
        return self.issue(Op.EVICT_CLEAN, line)

    async def wait_evicted(self, line):
        txn = self.evict(line)
        await txn.done.wait()

    def victim_line(self):
        idle = [line for line in self.lines if line not in self.by_line
                and not any(pending[1] == line for pending in self.pending_snoops)]
        return self.rng.choice(idle) if idle else None

    # grants
    def data_complete(self, txn):
        # an uncorrectable array beat still grants the line, so the core keeps what it got
        granted = txn.err == Err.NONE or (txn.err == Err.DATA and txn.grant != Priv.I)
        if granted and txn.op in (Op.READ_SHARED, Op.READ_UNIQUE, Op.CLEAN_UNIQUE):
            self.env.scoreboard.before_install(self.index, txn.line, txn.grant)
            self.lines[txn.line] = [txn.grant, txn.data]
            self.installed[txn.line] = self.env.cycle
        super().data_complete(txn)
        if txn.err == Err.NONE and txn.op in (Op.READ_UNIQUE, Op.CLEAN_UNIQUE):
            self._maybe_store(txn)

    def _maybe_store(self, txn):
        # a core usually asks for ownership to write the line
        if (txn.grant == Priv.E and self.store_after_unique
                and self.rng.random() < self.store_after_unique):
            self.store(txn.line)

    def on_rsp(self, fields):
        txn = self._txn_for(fields["txn_id"], "RSP")
        if (txn.op == Op.CLEAN_UNIQUE and fields["kind"] == RspKind.COMP
                and fields["err"] == Err.NONE):
            entry = self.lines.get(txn.line)
            if entry is None:
                raise ProtocolError(f"{txn.describe()}: upgrade granted after the copy was lost")
            self.env.scoreboard.before_install(self.index, txn.line, Priv(fields["state"]))
            entry[0] = Priv(fields["state"])
            super().on_rsp(fields)
            self._maybe_store(txn)
            return
        super().on_rsp(fields)

    # snoops
    def on_snp(self, fields):
        kind = SnpKind(fields["kind"])
        line = fields["line_addr"]
        self.env.scoreboard.snoop_received(self.index, kind, line, fields)
        txn = self.by_line.get(line)
        writeback = (txn is not None and txn.op == Op.WRITE_BACK_DIRTY and not txn.dbid_received
                     and not txn.data_taken_by_snoop)
        entry = self.lines.get(line)
        state = entry[0] if entry else Priv.I
        data = None
        if kind == SnpKind.STASH:
            self.env.io.offer_seen(line)
            # rule 8: decline whenever a request of ours for the line is outstanding
            idle = (txn is None and state == Priv.I and line not in self.stash_offers.values()
                    and not any(pending[1] == line for pending in self.pending_snoops))
            if idle and self.rng.random() < self.stash_accept:
                answer = SrspKind.STASH_ACCEPT
                self.stash_offers[(fields["slice"], fields["handle"] & 0x3F)] = line
            else:
                answer = SrspKind.STASH_DECLINE
            self.env.scoreboard.stash_answered(self.index, line, answer == SrspKind.STASH_ACCEPT)
            final = state
        else:
            answer = SrspKind.SNOOP
            if writeback:
                data = txn.writeback_data
                txn.data_taken_by_snoop = True
                final = Priv.I
            elif kind == SnpKind.INVALIDATE:
                data = entry[1] if state == Priv.M else None
                final = Priv.I
            else:
                data = entry[1] if state == Priv.M else None
                final = Priv.S if state != Priv.I and self.keep_on_snp_shared else Priv.I
            if final == Priv.I:
                self.lines.pop(line, None)
            elif entry is not None:
                entry[0] = final
        self.env.scoreboard.snoop_answered(self.index, kind, line, final, data)
        low, high = self.snoop_delay
        due = self.env.cycle + self.rng.randint(low, high)
        if kind == SnpKind.STASH and self.stash_delay is not None:
            due = self.env.cycle + self.stash_delay
        srsp = SRSP.pack(kind=answer, slice=fields["slice"], handle=fields["handle"],
                         state=final, data_follows=int(data is not None))
        beats = []
        if data is not None:
            beats = [WDAT.pack(data=beat_of(data, beat), beat=beat, slice=fields["slice"],
                               handle=snoop_handle(fields["handle"])) for beat in range(2)]
        self.pending_snoops.append((due, line, srsp, beats))

    def stash_delivery(self, fields):
        key = (fields["slice"], fields["handle"] & 0x3F)
        line = self.stash_offers.get(key)
        if line is None:
            raise ProtocolError(f"core {self.index}: stash data from slice {fields['slice']} "
                                f"handle {fields['handle']} that it never accepted")
        txn = self.stash_txns.get(key)
        if txn is None:
            txn = Txn(agent=self.index, op=Op.WRITE_STASH, line=line, txn_id=-1,
                      issue_cycle=self.env.cycle)
            self.stash_txns[key] = txn
        txn.stash_txn_ids.append(fields["txn_id"])
        if fields["beat"] == 1:
            del self.stash_offers[key]
            del self.stash_txns[key]
        return txn

    def stash_installed(self, txn):
        # State I answers an accept that came after the offer had lapsed: nothing to install
        # and no CompAck, but the hold on the line ends here.
        if txn.grant == Priv.I:
            self.env.scoreboard.stash_refused(self.index, txn)
            self.stash_refusals.append((self.env.cycle, txn.line))
            self.release_held(txn.line)
            return
        if txn.err == Err.NONE:
            self.env.scoreboard.before_install(self.index, txn.line, txn.grant)
            self.env.scoreboard.stash_received(self.index, txn)
            self.lines[txn.line] = [txn.grant, txn.data]
            self.installed[txn.line] = self.env.cycle
        self.send_comp_ack(txn)
        self.release_held(txn.line)

    def tick(self):
        if self.delayed_srsp:
            due = [entry for entry in self.delayed_srsp if entry[0] <= self.env.cycle]
            for entry in due:
                self.srsp_queue.append(entry[1])
                self.delayed_srsp.remove(entry)
        if self.delayed_wdat:
            due = [entry for entry in self.delayed_wdat if entry[0] <= self.env.cycle]
            for entry in due:
                self.wdat_queue.append(entry[1])
                self.delayed_wdat.remove(entry)
        if not self.pending_snoops:
            return
        keep = []
        for pending in self.pending_snoops:
            if pending[0] <= self.env.cycle:
                # the data beats follow their SRSP, never overtake it
                self.srsp_queue.append((pending[2], pending[3]) if pending[3] else pending[2])
                self.snoops_answered += 1
            else:
                keep.append(pending)
        self.pending_snoops = keep


class PortDriver:
    """Samples and drives every agent channel once a cycle from one coroutine."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.dut = dut
        self.req_payload = [getattr(dut, f"a{n}_req") for n in range(NUM_AGENTS)]
        self.wdat_payload = [getattr(dut, f"a{n}_wdat") for n in range(NUM_AGENTS)]
        self.srsp_payload = [getattr(dut, f"a{n}_srsp") for n in range(NUM_CORES)]
        self.rdat_payload = [getattr(dut, f"a{n}_rdat") for n in range(NUM_AGENTS)]
        self.rsp_payload = [getattr(dut, f"a{n}_rsp") for n in range(NUM_AGENTS)]
        self.snp_payload = [getattr(dut, f"a{n}_snp") for n in range(NUM_CORES)]
        self.rdat_valid_handle = dut.rdat_valid
        self.rsp_valid_handle = dut.rsp_valid
        self.snp_valid_handle = dut.snp_valid
        self.credit_handles = [(getattr(dut, name), name, attr, limit)
                               for name, attr, limit in (("req_credit", "req_credits", REQ_CREDITS),
                                                         ("wdat_credit", "wdat_credits", WDAT_CREDITS),
                                                         ("srsp_credit", "srsp_credits", SRSP_CREDITS))]
        self.driven = {}
        self.rdat_ready = 0
        self.rsp_ready = 0
        self.snp_ready = 0
        self.req_valid = 0
        self.wdat_valid = 0
        self.srsp_valid = 0
        self.sent_reqs = []
        self.ready_fixed = None
        self.snp_head_since = {}
        for handle in self.req_payload + self.wdat_payload + self.srsp_payload:
            self._write(handle, 0)

    def _write(self, handle, value):
        if self.driven.get(handle._name) != value:
            handle.value = value
            self.driven[handle._name] = value

    def check_reset_outputs(self):
        """Every valid, credit and interrupt output is low while reset is asserted."""
        for name in ("rdat_valid", "rsp_valid", "snp_valid", "req_credit", "wdat_credit",
                     "srsp_credit", "irq_core", "irq_error", "pslverr"):
            value = self._read(getattr(self.dut, name))
            if value:
                raise ProtocolError(f"{name} is {value:#x} during reset")
        for index in range(self.env.num_slices):
            for channel in ("arvalid", "awvalid", "wvalid"):
                if self._read(getattr(self.dut, f"m{index}_axi_{channel}")):
                    raise ProtocolError(f"slice {index} {channel} high during reset")
        if self._read(self.dut.pready) == 0:
            raise ProtocolError("pready low during reset")

    def idle(self):
        for name in ("req_valid", "wdat_valid", "srsp_valid", "rdat_ready", "rsp_ready",
                     "snp_ready"):
            self._write(getattr(self.dut, name), 0)
        self.req_valid = self.wdat_valid = self.srsp_valid = 0
        self.rdat_ready = self.rsp_ready = self.snp_ready = 0
        self.sent_reqs = []
        self.snp_head_since = {}

    @staticmethod
    def _read(handle):
        # We parse the simulator's bit string ourselves, because building a LogicArray
        # for every read cost more than the rest of the cycle. X or Z gives None.
        try:
            return int(handle._handle.get_signal_val_binstr(), 2)
        except ValueError:
            return None

    def _known(self, handle, what):
        value = self._read(handle)
        if value is None:
            raise ProtocolError(f"{what} is unknown out of reset")
        return value

    def step(self):
        env = self.env
        agents = env.agents
        cycle = env.cycle

        # transfers that completed at this edge
        for txn in self.sent_reqs:
            txn.accept_cycle = cycle
            env.scoreboard.request_accepted(txn)
        self.sent_reqs = []

        fire = self._known(self.rdat_valid_handle, "rdat_valid") & self.rdat_ready
        agent = 0
        while fire:
            if fire & 1:
                fields = RDAT.unpack(self._read(self.rdat_payload[agent]))
                agents[agent].notify("rdat", fields)
                agents[agent].on_rdat(fields)
            fire >>= 1
            agent += 1
        fire = self._known(self.rsp_valid_handle, "rsp_valid") & self.rsp_ready
        agent = 0
        while fire:
            if fire & 1:
                fields = RSP.unpack(self._read(self.rsp_payload[agent]))
                agents[agent].notify("rsp", fields)
                agents[agent].on_rsp(fields)
            fire >>= 1
            agent += 1
        snp_valid = self._known(self.snp_valid_handle, "snp_valid")
        if snp_valid:
            for index in range(NUM_CORES):
                if snp_valid >> index & 1:
                    self.snp_head_since.setdefault(index, cycle)
        fire = snp_valid & self.snp_ready
        agent = 0
        while fire:
            if fire & 1:
                fields = SNP.unpack(self._read(self.snp_payload[agent]))
                fields["head_since"] = self.snp_head_since.pop(agent)
                agents[agent].notify("snp", fields)
                agents[agent].on_snp(fields)
            fire >>= 1
            agent += 1

        # credits
        for handle, name, attr, limit in self.credit_handles:
            pulses = self._known(handle, name)
            agent = 0
            while pulses:
                if pulses & 1:
                    value = getattr(agents[agent], attr) + 1
                    if value > limit:
                        raise ProtocolError(f"agent {agent}: {name} beyond the buffer depth {limit}")
                    setattr(agents[agent], attr, value)
                    if attr == "req_credits" and agents[agent].first_req_credit is None:
                        agents[agent].first_req_credit = cycle
                pulses >>= 1
                agent += 1

        # inbound channels
        req_valid = wdat_valid = srsp_valid = 0
        for agent in agents:
            if agent.is_core:
                agent.tick()
            if agent.req_queue and agent.req_credits:
                txn = agent.req_queue.popleft()
                agent.req_credits -= 1
                self._write(self.req_payload[agent.index], agent.req_word(txn))
                req_valid |= 1 << agent.index
                self.sent_reqs.append(txn)
            if agent.wdat_queue and agent.wdat_credits:
                agent.wdat_credits -= 1
                self._write(self.wdat_payload[agent.index], agent.wdat_queue.popleft())
                wdat_valid |= 1 << agent.index
            if agent.is_core and agent.srsp_queue and agent.srsp_credits:
                agent.srsp_credits -= 1
                word = agent.srsp_queue.popleft()
                if isinstance(word, tuple):
                    word, beats = word
                    agent.wdat_queue.extend(beats)
                agent.notify("srsp", SRSP.unpack(word))
                self._write(self.srsp_payload[agent.index], word)
                srsp_valid |= 1 << agent.index
        self._write(self.dut.req_valid, req_valid)
        self._write(self.dut.wdat_valid, wdat_valid)
        self._write(self.dut.srsp_valid, srsp_valid)

        # outbound ready
        if self.ready_fixed is not None:
            rdat = rsp = snp = self.ready_fixed
        else:
            rdat = rsp = snp = 0
            rng = env.rng
            for agent in agents:
                probability = agent.ready_probability
                if probability >= 1.0:
                    rdat |= 1 << agent.index
                    rsp |= 1 << agent.index
                    snp |= 1 << agent.index
                else:
                    if rng.random() < probability:
                        rdat |= 1 << agent.index
                    if rng.random() < probability:
                        rsp |= 1 << agent.index
                    if rng.random() < probability:
                        snp |= 1 << agent.index
        for agent in agents:
            if agent.snp_held:
                snp &= ~(1 << agent.index)
        self.rdat_ready = rdat & ((1 << NUM_AGENTS) - 1)
        self.rsp_ready = rsp & ((1 << NUM_AGENTS) - 1)
        self.snp_ready = snp & ((1 << NUM_CORES) - 1)
        self._write(self.dut.rdat_ready, self.rdat_ready)
        self._write(self.dut.rsp_ready, self.rsp_ready)
        self._write(self.dut.snp_ready, self.snp_ready)
        self.req_valid, self.wdat_valid, self.srsp_valid = req_valid, wdat_valid, srsp_valid

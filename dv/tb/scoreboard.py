"""Checks on every beat, snoop and memory access, and the model comparison in ordered mode."""

import hashlib

from .messages import Op, Priv, Err, SnpKind, LINE_BYTES
from .model import apply_atomic, atomic_bytes


class CheckFailure(AssertionError):
    pass


class Scoreboard:
    def __init__(self, env):
        self.env = env
        self.golden = {}
        self.history = {}
        self.versions = 0
        self.errors = []
        self.window = None
        self.stashing = set()
        self.pending = {}
        self.track_atomics = True
        self.data_errors = []
        self.uncorrectable = {}
        self.snoop_log = []
        self.stale_offers = []
        self.windows = {}
        self.counts = dict(reads=0, snoops=0, memory_reads=0, memory_writes=0, victims=0)

    def fail(self, message):
        self.errors.append(message)
        self.env.log.error(message)
        raise CheckFailure(message)

    # line versions
    def current(self, line):
        data = self.golden.get(line)
        if data is None:
            data = self.env.memory.store.line(line)
        return data

    def new_version(self, line, core):
        self.versions += 1
        data = hashlib.blake2b(f"{line}:{core}:{self.versions}".encode(), digest_size=LINE_BYTES,
                               person=b"smn-store").digest()
        self.history.setdefault(line, [(0, self.current(line))]).append((self.env.cycle, data))
        self.golden[line] = data
        return data

    def fresh_data(self, line, agent):
        """A new line value that no copy holds yet."""
        self.versions += 1
        return hashlib.blake2b(f"{line}:{agent}:{self.versions}".encode(), digest_size=LINE_BYTES,
                               person=b"smn-write").digest()

    def set_line(self, line, data):
        self.history.setdefault(line, [(0, self.current(line))]).append((self.env.cycle, data))
        self.golden[line] = data

    # injected data errors
    def data_error_stored(self, line, stored, beats):
        """The array's copy of line has uncorrectable beats, which hold these data bits."""
        self.uncorrectable[line] = (stored, tuple(sorted(beats)))

    def data_error_replaced(self, line):
        """A line write or an eviction took the array's bad copy away."""
        self.uncorrectable.pop(line, None)

    # writes made inside the cache whose moment the ports do not show
    def _plan(self, line, data):
        """Pending writes that data shows as done, or None when data fits no order."""
        pending = self.pending.get(line, [])
        for item in pending:
            if item["kind"] == "stash" and data == item["data"]:
                return [item]
        base = self.current(line)
        atomics = [item for item in pending if item["kind"] == "atomic"]
        covered = set()
        done = []
        for item in atomics:
            start, width = item["offset"], atomic_bytes(item["size"])
            if covered & set(range(start, start + width)):
                return None if data != base else []
            covered |= set(range(start, start + width))
            seen = data[start:start + width]
            if seen == base[start:start + width]:
                continue
            _, after = apply_atomic(base, start, item["op"], item["size"], item["operand"],
                                    item["compare"])
            if seen != after[start:start + width]:
                return None
            done.append(item)
        for index in range(LINE_BYTES):
            if index not in covered and data[index] != base[index]:
                return None
        return done

    def _resolve(self, line, item):
        if item["kind"] == "stash":
            self.set_line(line, item["data"])
        else:
            base = self.current(line)
            old, after = apply_atomic(base, item["offset"], item["op"], item["size"],
                                      item["operand"], item["compare"])
            item["before"] = old
            self.set_line(line, after)
        item["resolved"] = True
        self.pending[line].remove(item)
        if not self.pending[line]:
            del self.pending[line]

    def matches(self, line, data):
        """Data is the line's latest value, counting pending writes it shows as done."""
        if line not in self.pending:
            return data == self.current(line)
        plan = self._plan(line, data)
        if plan is None:
            return False
        for item in plan:
            self._resolve(line, item)
        return True

    def atomic_sent(self, txn):
        """The operand is on its way: from now on the slice may perform the atomic."""
        if not self.track_atomics:
            return
        item = dict(kind="atomic", txn=txn, offset=txn.offset, size=txn.atomic_size,
                    op=txn.atomic_op, operand=txn.operand, compare=txn.compare,
                    resolved=False, before=None, since=len(self.history.get(txn.line, [])))
        txn.pending_write = item
        self.pending.setdefault(txn.line, []).append(item)

    def atomic_done(self, txn):
        """The RDAT beat of an atomic: its old value against the line it must have seen."""
        item = getattr(txn, "pending_write", None)
        if txn.response != "atomic":
            if item is not None and item in self.pending.get(txn.line, []):
                self.pending[txn.line].remove(item)
                if not self.pending[txn.line]:
                    del self.pending[txn.line]
            return
        width = atomic_bytes(txn.atomic_size)
        if txn.data_word >> (8 * width):
            self.fail(f"{txn.describe()}: old value {txn.data_word:#x} wider than "
                      f"{8 * width} bits")
        if txn.beat_state.get(0) != Priv.I:
            self.fail(f"{txn.describe()}: atomic RDAT with state {txn.beat_state.get(0)}")
        if item is None:
            return
        if txn.err != Err.NONE:
            if item["resolved"]:
                self.fail(f"{txn.describe()}: answered {Err(txn.err).name} but the line "
                          "already showed its result")
            self.pending[txn.line].remove(item)
            if not self.pending[txn.line]:
                del self.pending[txn.line]
            return
        if item["resolved"]:
            if txn.data_word != item["before"]:
                self.fail(f"{txn.describe()}: returned {txn.data_word:#x}, but the line showed "
                          f"its result on {item['before']:#x}")
            return
        base = self.current(txn.line)
        current = int.from_bytes(base[txn.offset:txn.offset + width], "little")
        if txn.data_word == current:
            self._resolve(txn.line, item)
            return
        # an atomic that left the value unchanged may have run before a later store
        history = self.history.get(txn.line, [])[max(0, item["since"] - 1):]
        for _, data in history:
            seen = int.from_bytes(data[txn.offset:txn.offset + width], "little")
            if seen == txn.data_word and apply_atomic(data, txn.offset, txn.atomic_op,
                                                      txn.atomic_size, txn.operand,
                                                      txn.compare)[1] == data:
                self.pending[txn.line].remove(item)
                if not self.pending[txn.line]:
                    del self.pending[txn.line]
                return
        self.fail(f"{txn.describe()}: returned old value {txn.data_word:#x}, the line holds "
                  f"{current:#x}")

    def accept_loss(self, line, survivor=None):
        """The cache may lose this line's data (a failed victim write): memory's copy is latest,
        or survivor where the test knows which older copy the cache writes back instead."""
        self.golden[line] = self.env.memory.store.line(line) if survivor is None else survivor
        self.history.setdefault(line, []).append((self.env.cycle, self.golden[line]))

    def forget_private_data(self):
        """After a reset of the block every line is what memory holds."""
        self.golden.clear()
        self.history.clear()

    def _version_name(self, line, data):
        for index, (cycle, value) in enumerate(self.history.get(line, [])):
            if value == data:
                return f"version {index} written at cycle {cycle}"
        if data == self.env.memory.store.line(line):
            return "the memory copy"
        return "no version ever written"

    # requests
    def request_issued(self, txn):
        txn.issue_version = len(self.history.get(txn.line, [])) - 1
        if self.env.ordered:
            memory = self.env.memory
            txn.expected = self.env.model.access(
                txn.agent, txn.op, txn.line, txn.cls, self.env.core_view,
                stash_target=txn.stash_target, atomic_op=txn.atomic_op,
                atomic_size=txn.atomic_size, offset=txn.offset,
                write_fails=txn.line in memory.write_errors,
                read_fails=txn.line in memory.read_errors)
            window = dict(txn=txn, snoops=[], reads=[], writes=[], last=self.env.cycle)
            if self.env.ordered == "slice":
                self.windows[self.env.model.map.slice_of(txn.line)] = window
            else:
                self.window = window

    def request_accepted(self, txn):
        pass

    def request_done(self, txn):
        pass

    def read_data(self, txn):
        self.counts["reads"] += 1
        if txn.response == "comp_state":
            if txn.grant != Priv.E:
                self.fail(f"{txn.describe()}: upgrade granted {txn.grant.name}, not E")
            return
        if txn.beat_state and txn.beat_state.get(0) != txn.beat_state.get(1):
            self.fail(f"{txn.describe()}: beats grant different states {txn.beat_state}")
        if txn.err == Err.DATA and txn.line not in self.env.memory.read_errors:
            # uncorrectable array data: the flagged beat is garbage, the other must be right
            good = [beat for beat, error in txn.beat_err.items() if error == Err.NONE]
            current = self.current(txn.line)
            for beat in good:
                if txn.data[beat * 32:(beat + 1) * 32] != current[beat * 32:(beat + 1) * 32]:
                    self.fail(f"{txn.describe()}: beat {beat} without error flag is wrong")
            flagged = sorted(beat for beat, error in txn.beat_err.items() if error == Err.DATA)
            self.data_errors.append((txn.line, flagged))
            if txn.line in self.uncorrectable:
                stored, beats = self.uncorrectable[txn.line]
                if tuple(flagged) != beats:
                    self.fail(f"{txn.describe()}: ErrData on beats {flagged}, the injection "
                              f"left beats {list(beats)} uncorrectable")
                for beat in flagged:
                    wrong = {offset: txn.data[offset] ^ stored[offset]
                             for offset in range(beat * 32, (beat + 1) * 32)
                             if txn.data[offset] != stored[offset]}
                    if wrong:
                        self.fail(f"{txn.describe()}: flagged beat {beat} differs from the "
                                  f"stored data bits by {self._bytes(wrong)}")
            return
        if txn.err != Err.NONE:
            if self.env.memory.read_errors and txn.line in self.env.memory.read_errors:
                if any(error != Err.DATA for error in txn.beat_err.values()) or txn.grant != Priv.I:
                    self.fail(f"{txn.describe()}: memory read error answered with beat errors "
                              f"{[e.name for e in txn.beat_err.values()]} and state "
                              f"{txn.grant.name}, expected ErrData on both beats and state I")
            return
        if txn.line in self.env.memory.read_errors:
            self.fail(f"{txn.describe()}: memory returned SLVERR but both RDAT beats carry no "
                      f"error (state {txn.grant.name})")
        expected_grant = {Op.READ_SHARED: Priv.S, Op.READ_UNIQUE: Priv.E,
                          Op.CLEAN_UNIQUE: Priv.E, Op.READ_ONCE: Priv.I}.get(txn.op)
        if expected_grant is None:
            self.fail(f"{txn.describe()}: read data for an operation that takes none")
        if txn.grant != expected_grant:
            self.fail(f"{txn.describe()}: granted {txn.grant.name}, expected {expected_grant.name}")
        if txn.op == Op.READ_ONCE:
            if self.matches(txn.line, txn.data):
                return
            history = self.history.get(txn.line)
            if history is None:
                allowed = [self.current(txn.line)]
            else:
                first = max(0, getattr(txn, "issue_version", 0))
                allowed = [data for _, data in history[first:]]
            if txn.data not in allowed:
                self.fail(f"{txn.describe()}: ReadOnce returned {self._version_name(txn.line, txn.data)}, "
                          "not a version current during the request")
            return
        if not self.matches(txn.line, txn.data):
            self.fail(f"{txn.describe()}: returned {self._version_name(txn.line, txn.data)}, "
                      f"latest is {self._version_name(txn.line, self.current(txn.line))}")

    def before_install(self, core, line, grant):
        for agent in self.env.cores:
            if agent.index == core:
                continue
            state = agent.state(line)
            if grant in (Priv.E, Priv.M) and state != Priv.I:
                self.fail(f"core {core} granted {grant.name} on line {line:#x} while core "
                          f"{agent.index} holds {state.name}")
            if grant == Priv.S and state in (Priv.E, Priv.M):
                self.fail(f"core {core} granted S on line {line:#x} while core {agent.index} "
                          f"holds {state.name}")

    def writeback_sent(self, txn):
        if not self.matches(txn.line, txn.writeback_data):
            self.fail(f"{txn.describe()}: writeback of a stale copy")

    # stash
    def stash_written(self, txn):
        """The I/O agent's new line. It becomes the latest once a copy or the Comp shows it."""
        data = self.fresh_data(txn.line, 16)
        item = dict(kind="stash", data=data, txn=txn, resolved=False)
        txn.pending_write = item
        self.pending.setdefault(txn.line, []).append(item)
        return data

    def stash_done(self, txn):
        item = getattr(txn, "pending_write", None)
        if item is None or item["resolved"]:
            return
        if txn.err == Err.NONE:
            self._resolve(txn.line, item)
        else:
            self.pending[txn.line].remove(item)
            if not self.pending[txn.line]:
                del self.pending[txn.line]

    def stash_answered(self, core, line, accepted):
        if self.env.ordered:
            self.env.model.stash_answer(line, core, accepted)

    def stash_refused(self, core, txn):
        """The answer to an accept that came after its offer had lapsed."""
        where = f"core {core}: late stash accept of line {txn.line:#x}"
        states = sorted({state.name for state in txn.beat_state.values()})
        errors = sorted({error.name for error in txn.beat_err.values()})
        if states != ["I"] or errors != [Err.PROTOCOL.name]:
            self.fail(f"{where} answered with states {states} and errors {errors}, expected "
                      "I and PROTOCOL on both beats")
        if any(txn.beats.values()):
            self.fail(f"{where} answered with data, expected zero beats")
        if any(txn.stash_txn_ids):
            self.fail(f"{where} answered with txn_id {txn.stash_txn_ids}, expected 0")
        if txn.rsp_handle >> 6 & 1:
            self.fail(f"{where} answered with handle {txn.rsp_handle:#x}, snoop bit set")
        if self.env.ordered:
            self.env.model.stash_lapsed(txn.line, core)

    def stash_received(self, core, txn):
        if txn.grant != Priv.E:
            self.fail(f"core {core}: stash of line {txn.line:#x} granted {txn.grant.name}, not E")
        if not self.matches(txn.line, txn.data):
            self.fail(f"core {core}: stash of line {txn.line:#x} delivered "
                      f"{self._version_name(txn.line, txn.data)}")

    # snoops
    def snoop_received(self, core, kind, line, fields):
        self.counts["snoops"] += 1
        agent = self.env.agents[core]
        if fields["slice"] != self.env.model.map.slice_of(line):
            self.fail(f"snoop to core {core} for line {line:#x} names slice {fields['slice']}")
        if not (fields["handle"] >> 6) & 1:
            self.fail(f"snoop to core {core} for line {line:#x} has a handle without the snoop bit")
        state, writeback, evict = agent.holders_view(line)
        if kind != SnpKind.STASH and state == Priv.I and not writeback and not evict:
            self.fail(f"{kind.name} snoop to core {core} for line {line:#x}, which it neither "
                      "holds nor is evicting (core-valid bits are not exact)")
        # An offer that lapsed while its SnpStash waited at the port may reach a core that
        # has fetched the line since. It is declined, and only that case is let through.
        if kind == SnpKind.STASH and state != Priv.I:
            installed = getattr(agent, "installed", {}).get(line)
            if installed is None or installed <= fields.get("head_since", self.env.cycle):
                self.fail(f"SnpStash to core {core} for line {line:#x}, which it holds in "
                          f"{state.name}")
            self.stale_offers.append((core, line))
        if kind == SnpKind.SHARED and state == Priv.S:
            self.fail(f"SnpShared to core {core} for line {line:#x}, which it holds in S "
                      "(it is not the owner)")
        window = self._window(fields["slice"])
        if window is not None:
            window["snoops"].append((core, kind, line))
        self.snoop_log.append((core, kind, line))

    def snoop_answered(self, core, kind, line, final, data):
        stash = any(item["kind"] == "stash" for item in self.pending.get(line, []))
        if data is not None and not stash and not self.matches(line, data):
            self.fail(f"core {core} answered a snoop on line {line:#x} with a stale copy")

    # memory
    def memory_read(self, slice_index, arid, address, length, size, burst):
        self.counts["memory_reads"] += 1
        line = address // LINE_BYTES
        where = f"slice {slice_index} AR {address:#x} id {arid}"
        if address % LINE_BYTES or length != 1 or size != 5 or burst != 1:
            self.fail(f"{where}: expected a 64-byte aligned INCR burst of 2 beats of 32 bytes, "
                      f"got len {length} size {size} burst {burst}")
        if self.env.model.map.slice_of(line) != slice_index:
            self.fail(f"{where}: the line belongs to slice {self.env.model.map.slice_of(line)}")
        if self.env.memory.outstanding_writes(line):
            self.fail(f"{where}: read of a line whose write has not had its B response")
        if self.env.memory.outstanding_reads(line):
            self.fail(f"{where}: second read of a line already being fetched")
        for agent in self.env.cores:
            if agent.state(line) != Priv.I:
                self.fail(f"{where}: memory read while core {agent.index} holds the line in "
                          f"{agent.state(line).name} (inclusion lost)")
        window = self._window(slice_index)
        if window is not None:
            window["reads"].append(line)

    def memory_write_address(self, slice_index, awid, address, length, size, burst):
        line = address // LINE_BYTES
        where = f"slice {slice_index} AW {address:#x} id {awid}"
        if address % LINE_BYTES or length != 1 or size != 5 or burst != 1:
            self.fail(f"{where}: expected a 64-byte aligned INCR burst of 2 beats of 32 bytes")
        if self.env.model.map.slice_of(line) != slice_index:
            self.fail(f"{where}: the line belongs to slice {self.env.model.map.slice_of(line)}")
        if self.env.memory.outstanding_writes(line):
            self.fail(f"{where}: second write of a line before the first one's B response")

    @staticmethod
    def _bytes(difference):
        return ", ".join(f"byte {offset} ^ {value:#04x}" for offset, value in difference.items())

    def memory_write(self, slice_index, awid, line, data):
        self.counts["memory_writes"] += 1
        if line in self.uncorrectable:
            # the array's copy goes out with its uncorrectable bits, and memory now holds them
            stored = self.uncorrectable[line][0]
            if data != stored:
                wrong = {offset: data[offset] ^ stored[offset] for offset in range(len(data))
                         if data[offset] != stored[offset]}
                self.fail(f"slice {slice_index} wrote line {line:#x} differing from the stored "
                          f"bits of its uncorrectable beats by {self._bytes(wrong)}")
            self.set_line(line, stored)
        elif not self.matches(line, data):
            self.fail(f"slice {slice_index} wrote line {line:#x} with "
                      f"{self._version_name(line, data)}, latest is "
                      f"{self._version_name(line, self.current(line))}")
        for agent in self.env.cores:
            if agent.state(line) in (Priv.E, Priv.M):
                self.fail(f"slice {slice_index} wrote back line {line:#x} while core "
                          f"{agent.index} holds it {agent.state(line).name}")
        window = self._window(slice_index)
        if window is not None:
            window["writes"].append(line)

    def _window(self, slice_index):
        if self.env.ordered == "slice":
            window = self.windows.get(slice_index)
        else:
            window = self.window
        if window is not None:
            window["last"] = self.env.cycle
        return window

    def slice_quiet_since(self, slice_index):
        window = self.windows.get(slice_index)
        return None if window is None else window["last"]

    # ordered mode
    def compare(self, txn):
        expected = txn.expected
        if self.env.ordered == "slice":
            window = self.windows.pop(self.env.model.map.slice_of(txn.line))
        else:
            window = self.window
            self.window = None
        if expected is None:
            return
        where = txn.describe()
        if sorted(window["snoops"]) != sorted(expected.snoops):
            self.fail(f"{where}: snoops {self._snoops(window['snoops'])}, expected "
                      f"{self._snoops(expected.snoops)}{self._victim(expected)}")
        reads = [expected.mem_read] if expected.mem_read is not None else []
        if window["reads"] != reads:
            self.fail(f"{where}: memory reads {[hex(l) for l in window['reads']]}, expected "
                      f"{[hex(l) for l in reads]} ({'miss' if reads else 'hit'} in the model)")
        if sorted(window["writes"]) != sorted(expected.mem_writes):
            self.fail(f"{where}: memory writes {[hex(l) for l in window['writes']]}, expected "
                      f"{[hex(l) for l in expected.mem_writes]}{self._victim(expected)}")
        if txn.response != expected.response:
            self.fail(f"{where}: answered {txn.response}, expected {expected.response}")
        expected_err = expected.err
        if (txn.line in self.uncorrectable and expected.hit and expected.response == "data"
                and expected.err == Err.NONE):
            expected_err = Err.DATA
        if txn.err != expected_err:
            self.fail(f"{where}: error {Err(txn.err).name}, expected {expected_err.name}")
        if expected.response in ("data", "comp_state") and txn.grant != expected.grant:
            self.fail(f"{where}: granted {txn.grant}, expected {expected.grant.name}")
        if expected.victim is not None:
            self.counts["victims"] += 1
        self.env.counts.expect(expected)

    @staticmethod
    def _snoops(snoops):
        return sorted(f"{kind.name}->core{core}@{line:#x}" for core, kind, line in snoops)

    @staticmethod
    def _victim(expected):
        victim = expected.victim
        if victim is None:
            return ""
        return (f" (model victim way {victim.way} line {victim.line:#x} tier {victim.tier.name} "
                f"core_valid {victim.core_valid:#06x})")

    # quiet points
    def check_quiet(self):
        """Private caches agree with each other and, in ordered mode, with the model's directory."""
        holders = {}
        for core in self.env.cores:
            for line, (state, _) in core.lines.items():
                holders.setdefault(line, []).append((core.index, state))
        for line, held in holders.items():
            owners = [core for core, state in held if state in (Priv.E, Priv.M)]
            if owners and len(held) > 1:
                self.fail(f"line {line:#x} held {held} with an owner among them")
            for core, state in held:
                if state == Priv.M and self.current(line) != self.env.cores[core].lines[line][1]:
                    self.fail(f"core {core} holds line {line:#x} modified with old data")
        if not self.env.ordered:
            return
        model = self.env.model
        for line, held in holders.items():
            entry = model.entry(line)
            if entry is None:
                self.fail(f"line {line:#x} held by {held} is not in the model (inclusion)")
            vector = sum(1 << core for core, _ in held)
            if entry.core_valid != vector:
                self.fail(f"line {line:#x}: model core_valid {entry.core_valid:#06x}, private "
                          f"caches {vector:#06x}")
            owner = [core for core, state in held if state in (Priv.E, Priv.M)]
            if (entry.owner is not None) != bool(owner) or (owner and entry.owner != owner[0]):
                self.fail(f"line {line:#x}: model owner {entry.owner}, private owners {owner}")
        for entry in model.resident_lines():
            if entry.core_valid and entry.line not in holders:
                self.fail(f"line {entry.line:#x}: model core_valid {entry.core_valid:#06x} but no "
                          "private cache holds it")

"""Secure-mode accounting: class counts in windows, thresholds, alarms, interrupts, agent counts."""

from dataclasses import dataclass
from typing import Dict, List, Tuple

from . import regs
from .messages import Op, SnpKind, Tier, NUM_CORES, NUM_AGENTS

COUNT_MAX = (1 << 32) - 1
RANDOM = 0
CROSS = 1
COUNT_BASE = (regs.RAND_COUNT, regs.XCORE_COUNT)
THRESH_BASE = (regs.RAND_THRESH, regs.XCORE_THRESH)
ALARM = (regs.RAND_ALARM, regs.XCORE_ALARM)
IRQ_CORE_MASK = (1 << NUM_CORES) - 1
ALLOCATING = {Op.READ_SHARED, Op.READ_UNIQUE, Op.CLEAN_UNIQUE, Op.READ_ONCE, Op.ATOMIC,
              Op.WRITE_STASH}


def own_bit(agent):
    return 1 << agent if agent < NUM_CORES else 0


@dataclass
class CountEvent:
    """One victim choice that evicted a valid line."""
    agent: int
    cls: int
    core_valid: int
    tier: Tier = Tier.UNHELD
    slice_index: int = 0

    @property
    def cross_core(self):
        return bool(self.core_valid & ~own_bit(self.agent))

    @property
    def random(self):
        return self.tier == Tier.RANDOM

    def receivers(self):
        others = self.core_valid & ~own_bit(self.agent)
        return [core for core in range(NUM_CORES) if others >> core & 1]


class CountModel:
    """The monitor's counting registers, one call per cycle in which something lands."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.counts = [[0] * 16, [0] * 16]
        self.thresholds = [[0] * 16, [0] * 16]
        self.alarms = [0, 0]
        self.irq_status = 0
        self.irq_enable = 0
        self.io_irq_core = 0
        self.caused = [0] * NUM_AGENTS
        self.received = [0] * NUM_AGENTS
        self.window_length = COUNT_MAX
        self.window_start = 0
        self.window_seq = 0
        self.swap_select = 0
        self.swap_data = 0
        self.crossings = []

    # windows
    def window_last(self):
        return self.window_start + self.window_length

    def advance(self, cycle):
        """Close every window whose last cycle is before this one."""
        if cycle <= self.window_last():
            return
        length = self.window_length + 1
        closed = (cycle - self.window_start) // length
        self.window_start += closed * length
        self.window_seq = (self.window_seq + closed) & COUNT_MAX
        self.counts = [[0] * 16, [0] * 16]

    def _close(self, cycle, length=None):
        self.counts = [[0] * 16, [0] * 16]
        self.window_seq = (self.window_seq + 1) & COUNT_MAX
        self.window_start = cycle + 1
        if length is not None:
            self.window_length = length

    # one cycle
    def cycle(self, cycle, events=(), writes=()):
        """Events of this cycle (any order, taken by slice) and APB writes whose access phase ends in it."""
        self.advance(cycle)
        written = {address: value for address, value in writes}
        plain = set()
        for counter, base in enumerate(COUNT_BASE):
            for cls in range(16):
                if base + 4 * cls in written:
                    plain.add((counter, cls))
        swap = None
        if regs.SWAP_DATA in written:
            swap = ((self.swap_select >> 4) & 1, self.swap_select & 0xF)

        plain_agents = set()
        for base in (regs.CAUSED_COUNT, regs.RECEIVED_COUNT):
            for agent in range(NUM_AGENTS):
                if base + 4 * agent in written:
                    plain_agents.add((base, agent))

        for event in sorted(events, key=lambda item: item.slice_index):
            self._count(event, plain, plain_agents)

        if swap is not None:
            counter, cls = swap
            self.swap_data = self.counts[counter][cls]
        for address, value in writes:
            self._write(address, value)
        if swap is not None:
            counter, cls = swap
            self.counts[counter][cls] = written[regs.SWAP_DATA] & COUNT_MAX

        length = written.get(regs.WINDOW_LENGTH)
        if length is not None:
            self._close(cycle, length & COUNT_MAX)
            self._restore_written(written, plain, swap)
        elif cycle == self.window_last():
            self._close(cycle)
            self._restore_written(written, plain, swap)

    def _restore_written(self, written, plain, swap):
        # a value written in the closing cycle becomes the first count of the new window
        for counter, cls in plain:
            self.counts[counter][cls] = written[COUNT_BASE[counter] + 4 * cls] & COUNT_MAX
        if swap is not None:
            counter, cls = swap
            self.counts[counter][cls] = written[regs.SWAP_DATA] & COUNT_MAX

    def _count(self, event, plain, plain_agents):
        if event.cross_core:
            if (regs.CAUSED_COUNT, event.agent) not in plain_agents:
                self.caused[event.agent] = (self.caused[event.agent] + 1) & COUNT_MAX
            for core in event.receivers():
                if (regs.RECEIVED_COUNT, core) not in plain_agents:
                    self.received[core] = (self.received[core] + 1) & COUNT_MAX
        for counter, taken in ((RANDOM, event.random), (CROSS, event.cross_core)):
            if not taken or (counter, event.cls) in plain:
                continue
            before = self.counts[counter][event.cls]
            after = min(before + 1, COUNT_MAX)
            self.counts[counter][event.cls] = after
            threshold = self.thresholds[counter][event.cls]
            if threshold and before < threshold <= after:
                self.alarms[counter] |= 1 << event.cls
                core = event.agent if event.agent < NUM_CORES else self.io_irq_core
                self.irq_status |= 1 << core
                self.crossings.append((counter, event.cls, event.agent))

    def _write(self, address, value):
        value &= COUNT_MAX
        for counter in (RANDOM, CROSS):
            if THRESH_BASE[counter] <= address < THRESH_BASE[counter] + 64:
                self.thresholds[counter][(address - THRESH_BASE[counter]) // 4] = value
            elif COUNT_BASE[counter] <= address < COUNT_BASE[counter] + 64:
                self.counts[counter][(address - COUNT_BASE[counter]) // 4] = value
            elif address == ALARM[counter]:
                self.alarms[counter] &= ~value & 0xFFFF
        if regs.CAUSED_COUNT <= address < regs.CAUSED_COUNT + 4 * NUM_AGENTS:
            self.caused[(address - regs.CAUSED_COUNT) // 4] = value
        elif regs.RECEIVED_COUNT <= address < regs.RECEIVED_COUNT + 4 * NUM_AGENTS:
            self.received[(address - regs.RECEIVED_COUNT) // 4] = value
        elif address == regs.SWAP_SELECT:
            self.swap_select = value & 0x1F
        elif address == regs.IO_IRQ_CORE:
            self.io_irq_core = value & 0xF
        elif address == regs.IRQ_STATUS:
            self.irq_status &= ~value & IRQ_CORE_MASK
        elif address == regs.IRQ_ENABLE:
            self.irq_enable = value & ((1 << 17) - 1)

    # reads
    def read(self, address):
        for counter in (RANDOM, CROSS):
            if THRESH_BASE[counter] <= address < THRESH_BASE[counter] + 64:
                return self.thresholds[counter][(address - THRESH_BASE[counter]) // 4]
            if COUNT_BASE[counter] <= address < COUNT_BASE[counter] + 64:
                return self.counts[counter][(address - COUNT_BASE[counter]) // 4]
            if address == ALARM[counter]:
                return self.alarms[counter]
        if regs.CAUSED_COUNT <= address < regs.CAUSED_COUNT + 4 * NUM_AGENTS:
            return self.caused[(address - regs.CAUSED_COUNT) // 4]
        if regs.RECEIVED_COUNT <= address < regs.RECEIVED_COUNT + 4 * NUM_AGENTS:
            return self.received[(address - regs.RECEIVED_COUNT) // 4]
        simple = {regs.SWAP_SELECT: self.swap_select, regs.SWAP_DATA: self.swap_data,
                  regs.WINDOW_LENGTH: self.window_length, regs.WINDOW_SEQ: self.window_seq,
                  regs.IO_IRQ_CORE: self.io_irq_core, regs.IRQ_ENABLE: self.irq_enable,
                  regs.IRQ_STATUS: self.irq_status}
        return simple[address]


# Events rebuilt from the ports

@dataclass
class Seen:
    """A request as the ports showed it, with the tracker that answered it."""
    txn: object
    first_answer: int


@dataclass
class Observed:
    agent: int
    cls: int
    line: int
    slice_index: int
    core_valid: int = 0
    earliest: int = 0
    latest: int = 0


class EventObserver:
    """Rebuilds victim events from the snoops they cause and the trackers that sent them.

    A victim snoop names its tracker, and the tracker's requests show up in the handles of their
    RDAT and RSP. The snoop belongs to the request answered last on that tracker before it while
    the agent is not done with that request, and to the tracker's next request otherwise.
    """

    def __init__(self, env):
        self.env = env
        self.answers: Dict[Tuple[int, int], List[Seen]] = {}
        self.snoops = []
        self.seen_txns = set()
        for agent in env.agents:
            agent.listeners.append(self.message)

    def reset(self):
        self.answers.clear()
        self.snoops.clear()
        self.seen_txns.clear()

    def message(self, agent, channel, fields):
        cycle = self.env.cycle
        if channel == "snp":
            if fields["kind"] == SnpKind.INVALIDATE:
                self.snoops.append((cycle, agent.index, fields["line_addr"], fields["slice"],
                                    fields["handle"] & 0x3F))
            return
        if channel == "rdat" and not fields["stash"]:
            txn = agent.txns.get(fields["txn_id"])
        elif channel == "rsp" and fields["kind"] == 0:
            txn = agent.txns.get(fields["txn_id"])
        else:
            return
        if txn is None or id(txn) in self.seen_txns:
            return
        self.seen_txns.add(id(txn))
        key = (fields["slice"], fields["handle"] & 0x3F)
        self.answers.setdefault(key, []).append(Seen(txn, cycle))

    def _owner(self, cycle, slice_index, tracker):
        """The request whose tracker sent a snoop in this cycle."""
        answers = self.answers.get((slice_index, tracker), [])
        before = [seen.txn for seen in answers if seen.first_answer <= cycle]
        after = [seen.txn for seen in answers if seen.first_answer > cycle]
        # a request's snoops all leave before the agent has finished with it, and the
        # tracker's next request looks up only after that
        if before and (before[-1].done_cycle is None or cycle <= before[-1].done_cycle):
            return before[-1]
        if after and after[0].issue_cycle <= cycle:
            return after[0]
        return None

    def events(self):
        """(events, problems): every victim with its requester, holders and cycle bounds."""
        grouped: Dict[Tuple[int, int], Observed] = {}
        problems = []
        mapping = self.env.model.map
        for cycle, core, line, slice_index, tracker in self.snoops:
            txn = self._owner(cycle, slice_index, tracker)
            if txn is not None and txn.line == line:
                # a ReadUnique, CleanUnique or Atomic hit snoops its own line
                continue
            if txn is None and (slice_index, tracker) not in self.answers:
                # flush and scrub steps run in trackers that never answer an agent, and their
                # evictions are no victim choices
                continue
            if (txn is None or txn.op not in ALLOCATING
                    or mapping.set_of(txn.line) != mapping.set_of(line)):
                problems.append(f"SnpInvalidate of line {line:#x} to core {core} at cycle {cycle} "
                                f"(slice {slice_index} tracker {tracker}) matches no miss in "
                                f"its set{'' if txn is None else ', only ' + txn.describe()}")
                continue
            key = (id(txn), line)
            observed = grouped.get(key)
            if observed is None:
                observed = Observed(agent=txn.agent, cls=txn.cls, line=line,
                                    slice_index=mapping.slice_of(line), earliest=txn.issue_cycle,
                                    latest=cycle)
                grouped[key] = observed
            observed.core_valid |= 1 << core
            observed.latest = min(observed.latest, cycle)
        return list(grouped.values()), problems


class CountChecker:
    """Keeps the count model in step with the traffic and compares it with the registers."""

    def __init__(self, env):
        self.env = env
        self.model = CountModel()
        self.observer = EventObserver(env)
        self.enabled = False
        self.built = None
        self.windowed = False
        self.touched = set()
        self.used = 0
        self.ordered_until = -1
        self.checked_reads = 0
        self.events_counted = 0
        self.mismatches = []

    def reset(self):
        self.model.reset()
        self.observer.reset()
        self.touched.clear()
        self.used = 0

    def enable(self):
        self.enabled = True

    async def write(self, address, value):
        """A register write made while no event is in flight, mirrored into the model."""
        await self.env.apb.write(address, value)
        self.model.cycle(self.env.cycle, writes=[(address, value)])

    async def detect(self):
        """Until the counters are built every count register reads zero, RegWindowLength too."""
        if self.built is None:
            self.built = (await self.env.apb.read(regs.WINDOW_LENGTH)) != 0
        return self.built

    # ordered traffic: the model's events are exact
    def expect(self, outcome):
        if outcome is None:
            return
        secure = self.env.model.slices[outcome.slice_index].config.secure
        self.ordered_until = self.env.cycle
        for raw in outcome.events:
            tier = raw["tier"] if secure else Tier.UNHELD
            event = CountEvent(agent=raw["agent"], cls=raw["cls"],
                               core_valid=raw["victim_core_valid"], tier=tier,
                               slice_index=outcome.slice_index)
            self.model.cycle(self.env.cycle, [event])
            self.events_counted += 1
            self._touch(event)

    def _touch(self, event):
        self.touched.add(regs.per_class(regs.RAND_COUNT, event.cls))
        self.touched.add(regs.per_class(regs.XCORE_COUNT, event.cls))
        if event.cross_core:
            self.touched.add(regs.per_agent(regs.CAUSED_COUNT, event.agent))
            for core in event.receivers():
                self.touched.add(regs.per_agent(regs.RECEIVED_COUNT, core))
            self.touched.update({regs.RAND_ALARM, regs.XCORE_ALARM, regs.IRQ_STATUS})

    async def check_touched(self):
        if not self.enabled or not self.touched:
            return
        addresses = sorted(self.touched)
        self.touched.clear()
        await self._compare(addresses)

    # concurrent traffic: events rebuilt from the ports
    async def check_observed(self):
        """At a quiet point: counts from the snoops seen since the last check."""
        if not self.enabled:
            return
        events, problems = self.observer.events()
        if problems:
            self.env.scoreboard.fail("count check: " + "; ".join(problems[:4]))
        fresh = [event for event in events[self.used:] if event.latest > self.ordered_until]
        if not fresh and self.used:
            return
        self.used = len(events)
        random_low = {}
        random_high = {}
        for observed in fresh:
            slice_config = self.env.model.slices[observed.slice_index].config
            event = CountEvent(agent=observed.agent, cls=observed.cls,
                               core_valid=observed.core_valid, slice_index=observed.slice_index)
            if event.cross_core and slice_config.secure:
                quotas = set(slice_config.quota)
                if quotas == {16}:
                    # every held line is shielded, so a victim held by another core is tier 4
                    event.tier = Tier.RANDOM
                elif quotas != {0}:
                    random_high[event.cls] = random_high.get(event.cls, 0) + 1
            self.model.cycle(self.env.cycle, [event])
            self.events_counted += 1
            self._touch(event)
        addresses = [regs.per_class(regs.XCORE_COUNT, cls) for cls in range(16)]
        addresses += [regs.per_agent(regs.CAUSED_COUNT, agent) for agent in range(NUM_AGENTS)]
        addresses += [regs.per_agent(regs.RECEIVED_COUNT, agent) for agent in range(NUM_AGENTS)]
        exact_random = [cls for cls in range(16) if cls not in random_high]
        addresses += [regs.per_class(regs.RAND_COUNT, cls) for cls in exact_random]
        addresses += [regs.RAND_ALARM, regs.XCORE_ALARM]
        self.touched.clear()
        await self._compare(addresses)
        await self._check_irq_status()
        for cls, high in random_high.items():
            address = regs.per_class(regs.RAND_COUNT, cls)
            value = await self.env.apb.read(address)
            low = self.model.counts[RANDOM][cls]
            if not low <= value <= low + high:
                self.env.scoreboard.fail(f"class {cls} random-tier count {value}, expected "
                                         f"{low} to {low + high} for {high} cross-core victims "
                                         "whose tier the ports do not show")
            self.model.counts[RANDOM][cls] = value

    async def _check_irq_status(self):
        """In concurrent traffic the order of one update's events is unknown, so is the crossing core."""
        if not await self.detect():
            return
        value = await self.env.apb.read(regs.IRQ_STATUS) & IRQ_CORE_MASK
        candidates = 0
        for _, cls, _ in self.model.crossings:
            for observed in self.observer.events()[0]:
                if observed.cls == cls:
                    candidates |= 1 << (observed.agent if observed.agent < NUM_CORES
                                        else self.model.io_irq_core)
        if bool(value) != bool(self.model.crossings) or value & ~candidates:
            self.env.scoreboard.fail(f"RegIrqStatus reads {value:#06x}; crossings "
                                     f"{self.model.crossings} allow only cores {candidates:#06x}")
        self.model.irq_status = value

    async def _compare(self, addresses):
        if not await self.detect():
            expected_of = lambda address: 0
        else:
            expected_of = self.model.read
        if self.windowed:
            addresses = [address for address in addresses
                         if not (regs.RAND_COUNT <= address < regs.XCORE_COUNT + 64)]
        for address in addresses:
            value = await self.env.apb.read(address)
            if address == regs.IRQ_STATUS:
                value &= IRQ_CORE_MASK
            self.checked_reads += 1
            expected = expected_of(address)
            if value != expected:
                message = (f"register {name_of(address)} reads {value:#x}, the count model "
                           f"expects {expected:#x} after {self.events_counted} events")
                self.mismatches.append(message)
                self.env.scoreboard.fail(message)


def name_of(address):
    for base, name, count in ((regs.RAND_COUNT, "RegRandCount", 16),
                              (regs.XCORE_COUNT, "RegXcoreCount", 16),
                              (regs.RAND_THRESH, "RegRandThresh", 16),
                              (regs.XCORE_THRESH, "RegXcoreThresh", 16),
                              (regs.CAUSED_COUNT, "RegCausedCount", NUM_AGENTS),
                              (regs.RECEIVED_COUNT, "RegReceivedCount", NUM_AGENTS)):
        if base <= address < base + 4 * count:
            return f"{name}[{(address - base) // 4}]"
    names = {regs.RAND_ALARM: "RegRandAlarm", regs.XCORE_ALARM: "RegXcoreAlarm",
             regs.IRQ_STATUS: "RegIrqStatus", regs.WINDOW_SEQ: "RegWindowSeq",
             regs.SWAP_DATA: "RegSwapData", regs.WINDOW_LENGTH: "RegWindowLength"}
    return names.get(address, f"{address:#06x}")

"""The test environment: clock, reset, agents, memory, scoreboard and watchdogs."""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from .agents import PortDriver, PrivateCache, IoAgent
from .apb import ApbDriver
from .counts import CountChecker
from .memory import Memory
from .messages import NUM_CORES, IO_AGENT, REQ_CREDITS, WDAT_CREDITS, SRSP_CREDITS, Priv, Op
from .model import CoreView, LlcModel
from .scoreboard import Scoreboard
from . import regs

CLOCK_PERIOD_NS = 2


def parameter(dut, name, default):
    value = os.environ.get(f"SMN_{name}")
    if value is not None:
        return int(value)
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, TypeError, ValueError):
        return default


class Watchdog(AssertionError):
    pass


class Env:
    def __init__(self, dut, seed=None, latency=150, max_cycles=200_000, hang_cycles=10_000,
                 ordered=False, ready_probability=1.0, memory_ready=1.0,
                 private_capacity=64, snoop_delay=(0, 8), store_after_unique=0.0):
        self.dut = dut
        self.log = logging.getLogger("cocotb.smn")
        for index in range(16):
            logging.getLogger(f"cocotb.{dut._name}.m{index}_axi").setLevel(logging.WARNING)
        self.num_slices = parameter(dut, "NUM_SLICES", 4)
        self.sets = parameter(dut, "SETS", 256)
        self.trackers = parameter(dut, "TRACKERS", 48)
        if seed is None:
            seed = int(os.environ.get("SMN_SEED", "1"))
        self.seed = seed
        self.rng = random.Random(seed)
        self.cycle = 0
        self.max_cycles = max_cycles
        self.hang_cycles = hang_cycles
        self.ordered = ordered
        self.in_reset = True
        self.reset_cycles_seen = 0
        self.last_progress = 0
        self.model = LlcModel(self.num_slices, self.sets)
        self.scoreboard = Scoreboard(self)
        self.cores = [PrivateCache(self, index, private_capacity, snoop_delay)
                      for index in range(NUM_CORES)]
        self.io = IoAgent(self, IO_AGENT)
        self.agents = self.cores + [self.io]
        for agent in self.agents:
            agent.ready_probability = ready_probability
            agent.on_complete = self._progress
        for core in self.cores:
            core.store_after_unique = store_after_unique
        self.memory_ready = memory_ready
        self.latency = latency
        self.hooks = []
        dut.rst_n.value = 0
        self.driver = PortDriver(self)
        self.driver.idle()
        self.apb = ApbDriver(dut)
        self.memory = Memory(self, self.num_slices, latency, memory_ready)
        self.counts = CountChecker(self)

    def _progress(self, txn):
        self.last_progress = self.cycle

    # processes
    async def start(self, reset_cycles=10):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start())
        cocotb.start_soon(self._run())
        await self.reset(reset_cycles)

    async def _run(self):
        clk = self.dut.clk
        while True:
            await RisingEdge(clk)
            self.cycle += 1
            if self.cycle > self.max_cycles:
                raise Watchdog(f"watchdog: {self.max_cycles} cycles passed")
            if self.in_reset:
                self.driver.idle()
                if self.reset_cycles_seen >= 1:
                    self.driver.check_reset_outputs()
                self.reset_cycles_seen += 1
                continue
            if self.cycle - self.last_progress > self.hang_cycles:
                busy = [txn for agent in self.agents for txn in agent.txns.values()]
                if busy:
                    stuck = ", ".join(txn.describe() for txn in busy[:8])
                    raise Watchdog(f"no request finished in {self.hang_cycles} cycles; "
                                   f"{len(busy)} outstanding: {stuck}")
                self.last_progress = self.cycle
            for hook in self.hooks:
                hook()
            self.driver.step()
            self.memory.tick()

    async def until(self, cycle):
        """Wait for the rising edge that makes the cycle count reach cycle."""
        remaining = cycle - self.cycle
        if remaining > 2:
            await Timer((remaining - 2) * CLOCK_PERIOD_NS, unit="ns")
        while self.cycle < cycle:
            await RisingEdge(self.dut.clk)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # reset
    async def reset(self, cycles=10, keep_memory=True):
        self.in_reset = True
        self.reset_cycles_seen = 0
        self.dut.rst_n.value = 0
        for agent in self.agents:
            agent.reset()
        self.scoreboard.window = None
        self.scoreboard.forget_private_data()
        self.model.reset()
        self.counts.reset()
        self.apb.idle()
        await self.cycles(cycles)
        # An AR or AW taken at the edge that started the reset is only recorded after this
        # coroutine resumed there, so the memory's records are cleared at the end of the reset.
        for part in self.memory.slices:
            part.reads_outstanding.clear()
            part.writes_outstanding.clear()
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.last_progress = self.cycle

    async def wait_credits(self, limit=None):
        """Wait until every port holds its full credit count after initialization."""
        limit = limit or (self.sets // 4 + 2000)
        start = self.cycle
        while not all(agent.req_credits == REQ_CREDITS and agent.wdat_credits == WDAT_CREDITS
                      and (not agent.is_core or agent.srsp_credits == SRSP_CREDITS)
                      for agent in self.agents):
            if self.cycle - start > limit:
                raise Watchdog(f"credits not returned {limit} cycles after reset")
            await RisingEdge(self.dut.clk)
        return self.cycle - start

    async def quiesce(self, idle=20, limit=50_000):
        start = self.cycle
        quiet = 0
        while quiet < idle:
            await RisingEdge(self.dut.clk)
            active = (any(agent.txns or agent.req_queue or agent.wdat_queue or agent.srsp_queue
                          for agent in self.agents)
                      or any(core.pending_snoops for core in self.cores)
                      or self.io.offers_due
                      or any(core.stash_offers for core in self.cores)
                      or self.memory.busy())
            quiet = 0 if active else quiet + 1
            if self.cycle - start > limit:
                raise Watchdog(f"not quiet after {limit} cycles: {self.describe_activity()}")
        if not self.ordered:
            await self.counts.check_observed()
        elif self.ordered == "slice":
            await self.counts.check_touched()

    def describe_activity(self):
        busy = [txn.describe() for agent in self.agents for txn in agent.txns.values()]
        queued = [f"agent {agent.index} queues {len(agent.req_queue)}/{len(agent.wdat_queue)}/"
                  f"{len(agent.srsp_queue)}" for agent in self.agents
                  if agent.req_queue or agent.wdat_queue or agent.srsp_queue]
        snoops = [f"core {core.index} owes {len(core.pending_snoops)} snoop answers"
                  for core in self.cores if core.pending_snoops]
        memory = [f"slice {part.slice_index} memory reads {sorted(map(hex, part.reads_outstanding))} "
                  f"writes {sorted(map(hex, part.writes_outstanding))}"
                  for part in self.memory.slices if part.reads_outstanding or part.writes_outstanding]
        parts = busy[:8] + queued + snoops + memory
        return "; ".join(parts) if parts else "nothing outstanding"

    # model view of private caches
    def core_view(self, core, line):
        state, writeback, evict = self.cores[core].holders_view(line)
        return CoreView(state=state, writeback_pending=writeback, evict_pending=evict)

    # ordered mode: one request in the whole system at a time
    async def run(self, agent, op, line, cls=0, **fields):
        agent = self.agents[agent] if isinstance(agent, int) else agent
        txn = agent.issue(op, line, cls, **fields)
        await txn.done.wait()
        await self.quiesce()
        self.scoreboard.compare(txn)
        self.scoreboard.check_quiet()
        await self.counts.check_touched()
        return txn

    async def evict(self, core, line):
        core = self.cores[core] if isinstance(core, int) else core
        entry = core.lines.get(line)
        if entry is None:
            return None
        if entry[0] == Priv.M:
            data = core.lines.pop(line)[1]
            return await self.run(core, Op.WRITE_BACK_DIRTY, line, writeback_data=data)
        core.lines.pop(line)
        return await self.run(core, Op.EVICT_CLEAN, line)

    # configuration, mirrored into the model
    async def set_mode(self, slice_index, secure=False, masks=False):
        value = (regs.SLICE_MODE_SECURE if secure else 0) | (regs.SLICE_MODE_MASKS if masks else 0)
        await self.apb.write(regs.per_slice(regs.SLICE_MODE, slice_index), value)
        self.model.configure(slice_index, secure=secure, masks_on=masks)
        if secure:
            self.counts.enable()
        await self.cycles(regs.CONFIG_DELAY + 2)

    async def set_all_modes(self, secure=False, masks=False):
        for index in range(self.num_slices):
            await self.set_mode(index, secure, masks)

    async def set_way_mask(self, cls, mask):
        await self.apb.write(regs.per_class(regs.WAY_MASK, cls), mask)
        self.model.set_way_mask(cls, mask)
        await self.cycles(regs.CONFIG_DELAY + 2)

    async def set_quota(self, cls, quota):
        await self.apb.write(regs.per_class(regs.QUOTA, cls), quota)
        self.model.set_quota(cls, quota)
        await self.cycles(regs.CONFIG_DELAY + 2)

    async def set_seed(self, slice_index, seed):
        await self.apb.write(regs.per_slice(regs.LFSR_SEED, slice_index), seed)
        self.model.load_seed(slice_index, seed)
        await self.cycles(regs.CONFIG_DELAY + 2)

    def reseed(self, seed):
        """Every random draw of the testbench from seed, as a new environment makes them."""
        self.seed = seed
        self.rng = random.Random(seed)
        for agent in self.agents:
            agent.reseed(seed)
        self.memory.reseed(seed)

    def set_read_latency(self, cycles):
        for part in self.memory.slices:
            part.latency = cycles

    def lines_in_set(self, slice_index, set_index, count, first_tag=1):
        return self.model.map.lines_in_set(slice_index, set_index, count, first_tag)

    def report(self, name, value, unit=""):
        self.log.info("MEASURED %s = %s %s", name, value, unit)
        print(f"MEASURED {name} = {value} {unit}".rstrip(), flush=True)


async def setup(dut, **settings):
    """Start a test: clock, reset, memory, and wait for every port's credits."""
    env = Env(dut, **settings)
    await env.start()
    await env.wait_credits()
    return env

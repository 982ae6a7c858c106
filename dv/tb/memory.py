"""Memory behind the slices' AXI masters: one shared store, added latency, chosen errors."""

import hashlib
import random
from collections import deque

import cocotb
from cocotb.triggers import Event
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.constants import AxiResp

from .messages import LINE_BYTES


def initial_line(line):
    return hashlib.blake2b(line.to_bytes(8, "little"), digest_size=LINE_BYTES,
                           person=b"smn-memory").digest()


class LineStore:
    """Byte-addressed store, filled with a fixed pattern per line until written."""

    def __init__(self, size=1 << 46):
        self.size = size
        self.lines = {}

    def __len__(self):
        return self.size

    def line(self, line):
        data = self.lines.get(line)
        return data if data is not None else initial_line(line)

    def __getitem__(self, key):
        start, stop = key.start, key.stop
        out = bytearray()
        address = start
        while address < stop:
            line, offset = divmod(address, LINE_BYTES)
            take = min(LINE_BYTES - offset, stop - address)
            out += self.line(line)[offset:offset + take]
            address += take
        return bytes(out)

    def __setitem__(self, key, data):
        address = key.start
        data = bytes(data)
        while data:
            line, offset = divmod(address, LINE_BYTES)
            take = min(LINE_BYTES - offset, len(data))
            current = bytearray(self.line(line))
            current[offset:offset + take] = data[:take]
            self.lines[line] = bytes(current)
            address += take
            data = data[take:]


async def write_burst(env, slice_index, w_channel, line, awlen):
    """The W beats of one burst as the line's bytes, with full strobes and WLAST checked."""
    beats = []
    for beat in range(awlen + 1):
        word = await w_channel.recv()
        strobe = int(word.wstrb)
        if strobe != (1 << 32) - 1:
            env.scoreboard.fail(f"slice {slice_index}: partial write strobe {strobe:#x} "
                                f"on line {line:#x}")
        if bool(int(word.wlast)) != (beat == awlen):
            env.scoreboard.fail(f"slice {slice_index}: WLAST wrong on beat {beat}")
        beats.append(int(word.wdata))
    return b"".join(beat.to_bytes(32, "little") for beat in beats)


class LatencyRead(AxiRamRead):
    """AXI RAM read side, pipelined: every burst answers a fixed number of cycles after AR."""

    def __init__(self, owner, bus, clock, reset, store):
        self.owner = owner
        self.responder = None
        super().__init__(bus, clock, reset, reset_active_level=False, size=store.size, mem=store)

    def _handle_reset(self, state):
        if state and self.responder is not None:
            self.responder.kill()
            self.responder = None
        super()._handle_reset(state)

    async def _process_read(self):
        owner = self.owner
        env = owner.env
        due = deque()
        wake = Event()

        async def respond():
            while True:
                while not due:
                    wake.clear()
                    await wake.wait()
                when, arid, address, length = due[0]
                await env.until(when)
                due.popleft()
                line = address // LINE_BYTES
                error = line in env.memory.read_errors
                data = self.mem[address:address + LINE_BYTES]
                for beat in range(length):
                    response = self.r_channel._transaction_obj()
                    response.rid = arid
                    response.rlast = beat == length - 1
                    response.rresp = AxiResp.SLVERR if error else AxiResp.OKAY
                    response.rdata = int.from_bytes(data[beat * 32:(beat + 1) * 32], "little")
                    await self.r_channel.send(response)
                owner.reads_outstanding.pop(line, None)

        if self.responder is not None:
            self.responder.kill()
        self.responder = cocotb.start_soon(respond())
        while True:
            request = await self.ar_channel.recv()
            arid = int(request.arid)
            address = int(request.araddr)
            owner.read_count += 1
            env.scoreboard.memory_read(owner.slice_index, arid, address, int(request.arlen),
                                       int(request.arsize), int(request.arburst))
            owner.reads_outstanding[address // LINE_BYTES] = arid
            due.append((env.cycle + owner.latency, arid, address, int(request.arlen) + 1))
            wake.set()


class LatencyWrite(AxiRamWrite):
    """AXI RAM write side: the line is stored and B sent a fixed number of cycles after the last W."""

    def __init__(self, owner, bus, clock, reset, store):
        self.owner = owner
        self.responder = None
        super().__init__(bus, clock, reset, reset_active_level=False, size=store.size, mem=store)

    def _handle_reset(self, state):
        if state and self.responder is not None:
            self.responder.kill()
            self.responder = None
        super()._handle_reset(state)

    async def _process_write(self):
        owner = self.owner
        env = owner.env
        due = deque()
        wake = Event()

        async def respond():
            while True:
                while not due:
                    wake.clear()
                    await wake.wait()
                when, awid, line, data = due[0]
                await env.until(when)
                due.popleft()
                error = line in env.memory.write_errors
                if not error:
                    self.mem[line * LINE_BYTES:(line + 1) * LINE_BYTES] = data
                owner.writes_outstanding.pop(line, None)
                response = self.b_channel._transaction_obj()
                response.bid = awid
                response.bresp = AxiResp.SLVERR if error else AxiResp.OKAY
                await self.b_channel.send(response)

        if self.responder is not None:
            self.responder.kill()
        self.responder = cocotb.start_soon(respond())
        while True:
            request = await self.aw_channel.recv()
            awid = int(request.awid)
            address = int(request.awaddr)
            line = address // LINE_BYTES
            env.scoreboard.memory_write_address(owner.slice_index, awid, address,
                                                int(request.awlen), int(request.awsize),
                                                int(request.awburst))
            owner.writes_outstanding[line] = awid
            data = await write_burst(env, owner.slice_index, self.w_channel, line,
                                     int(request.awlen))
            owner.write_count += 1
            env.scoreboard.memory_write(owner.slice_index, awid, line, data)
            due.append((env.cycle + env.memory.write_latency, awid, line, data))
            wake.set()


class SliceMemory:
    def __init__(self, env, slice_index, store, latency):
        self.env = env
        self.slice_index = slice_index
        self.latency = latency
        self.reads_outstanding = {}
        self.writes_outstanding = {}
        self.read_count = 0
        self.write_count = 0
        bus = AxiBus.from_prefix(env.dut, f"m{slice_index}_axi")
        self.write_if = LatencyWrite(self, bus.write, env.dut.clk, env.dut.rst_n, store)
        self.read_if = LatencyRead(self, bus.read, env.dut.clk, env.dut.rst_n, store)


class Memory:
    def __init__(self, env, num_slices, latency=150, ready_probability=1.0):
        self.env = env
        self.store = LineStore()
        self.read_errors = set()
        self.write_errors = set()
        self.write_latency = latency
        self.slices = [SliceMemory(env, index, self.store, latency) for index in range(num_slices)]
        self.sinks = [sink for part in self.slices for sink in
                      (part.read_if.ar_channel, part.write_if.aw_channel, part.write_if.w_channel)]
        self.reseed(env.seed)
        self.ready_probability = 1.0
        self.set_ready(ready_probability)

    def reseed(self, seed):
        self.rng = random.Random(seed * 7 + 3)

    def set_ready(self, probability):
        self.ready_probability = probability
        if probability >= 1.0:
            for sink in self.sinks:
                sink.pause = False

    def tick(self):
        """Random ready on AR, AW and W, redrawn every cycle."""
        if self.ready_probability < 1.0:
            rng = self.rng
            for sink in self.sinks:
                sink.pause = rng.random() >= self.ready_probability

    def busy(self):
        return any(part.reads_outstanding or part.writes_outstanding for part in self.slices)

    def outstanding_reads(self, line):
        return any(line in part.reads_outstanding for part in self.slices)

    def outstanding_writes(self, line):
        return any(line in part.writes_outstanding for part in self.slices)


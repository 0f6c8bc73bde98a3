"""Top-level testbench environment of sb_top."""

import json
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (
    AxiARSink, AxiAWSink, AxiBSource, AxiBTransaction, AxiRSource, AxiRTransaction, AxiWSink,
)

import sb_coverage as coverage
from axi_monitor import AxiRules
from hostmem import HostMemoryCore
from registers import Registers
from sb_model import ModelError, SubsystemModel
from sb_types import (
    AXI_DATA_BYTES, CONFIGS, NUM_CLIENTS, OP_READ, OP_READ_LOCK, OP_WRITE, OP_WRITE_UNLOCK, STATUS_NAMES,
    pack_array, pack_request, unpack_response,
)

CLOCK_NS = 3
ALL_CLIENTS = (1 << NUM_CLIENTS) - 1


def unsigned(value):
    try:
        return value.to_unsigned()
    except AttributeError:
        return int(value)


def bit_reader(handle):
    """Bound reader of a handle's bit string, for per-cycle sampling.

    Parsing the string with int(text, 2) raises ValueError on X or Z just as
    to_unsigned() does, and skips the LogicArray that handle.value builds.
    """
    return handle._handle.get_signal_val_binstr


class Pending:
    """A request handed to a client driver, and what became of it."""

    def __init__(self, cache, client, op, index, mask=0, data=0, not_before=0, expect_fixed=False, port="req",
                 func=0):
        self.cache = cache
        self.client = client
        self.op = op
        self.index = index
        self.mask = mask
        self.data = data
        self.not_before = not_before
        self.expect_fixed = expect_fixed
        self.port = port
        self.func = func
        self.tag = None
        self.txn = None
        self.grant = None
        self.rsp_cycle = None
        self.status = None
        self.rsp_data = None
        self.presented = None
        self.abandoned = False

    @property
    def done(self):
        return self.status is not None

    @property
    def latency(self):
        return None if self.rsp_cycle is None else self.rsp_cycle - self.grant


class Watch:
    """A side port that only samples: it drives nothing and never keeps the environment busy."""

    def __init__(self, env):
        self.env = env
        env.side_ports.append(self)

    def drive(self, cycle):
        pass

    def busy(self):
        return False

    def reset(self, keep_presented=False):
        pass

    def check_idle(self):
        return []


class CachePort:
    """Six client drivers and response monitors of one cache."""

    def __init__(self, env, name, lane="req"):
        self.env = env
        self.name = name
        self.lane = lane
        self.cfg = CONFIGS[name]
        dut = env.dut
        prefix = f"{name}_unlock" if lane == "unlock" else f"{name}_req"
        self.h_valid = getattr(dut, f"{prefix}_valid_i")
        self.h_ready = getattr(dut, f"{prefix}_ready_o")
        self.h_req = getattr(dut, f"{prefix}_i")
        self.read_ready = bit_reader(self.h_ready)
        self.queues = [deque() for _ in range(NUM_CLIENTS)]
        self.current = [None] * NUM_CLIENTS
        self.words = [0] * NUM_CLIENTS
        self.valid_bits = 0
        self.refused = [0] * NUM_CLIENTS
        self.refused_cycles = 0
        self.idle_cycles = 0
        self.grants = 0
        self.h_valid.value = 0
        self.h_req.value = 0

    def submit(self, pending):
        self.queues[pending.client].append(pending)
        return pending

    def busy(self):
        return self.valid_bits != 0 or any(self.queues)

    def sample(self, cycle):
        if not self.valid_bits:
            return False
        ready = int(self.read_ready(), 2)
        granted = self.valid_bits & ready
        refused = self.valid_bits & ~ready
        if refused:
            self.refused_cycles += 1
            for client in range(NUM_CLIENTS):
                if (refused >> client) & 1:
                    self.refused[client] += 1
        if not granted:
            self.idle_cycles += 1
            return False
        for client in range(NUM_CLIENTS):
            if (granted >> client) & 1:
                self.env.granted(self.name, self.current[client], cycle)
                self.current[client] = None
                self.grants += 1
        self.valid_bits &= ~granted
        return True

    def drive(self, cycle):
        changed = False
        queues = self.queues
        for client in range(NUM_CLIENTS) if any(queues) else ():
            if self.current[client] is not None or not queues[client]:
                continue
            head = queues[client][0]
            if head.not_before > cycle + 1:
                continue
            tag = self.env.responses[self.name].take_tag(client)
            if tag is None:
                continue
            queues[client].popleft()
            head.tag = tag
            head.presented = cycle + 1
            self.current[client] = head
            self.words[client] = pack_request(self.cfg, head)
            self.valid_bits |= 1 << client
            changed = True
        if changed:
            self.h_req.value = pack_array(self.words, self.cfg.req_bits)
            self.h_valid.value = self.valid_bits
        elif self._last_valid != self.valid_bits:
            self.h_valid.value = self.valid_bits
        self._last_valid = self.valid_bits

    _last_valid = 0

    def clear(self, keep_presented=True):
        for queue in self.queues:
            queue.clear()
        if not keep_presented:
            self.current = [None] * NUM_CLIENTS
            self.valid_bits = 0
            self.h_valid.value = 0
            self._last_valid = 0


class ResponsePort:
    """Response ready, handshakes and fixed-latency checks of one cache."""

    def __init__(self, env, name):
        self.env = env
        self.name = name
        self.cfg = CONFIGS[name]
        dut = env.dut
        self.h_valid = getattr(dut, f"{name}_rsp_valid_o")
        self.h_ready = getattr(dut, f"{name}_rsp_ready_i")
        self.h_rsp = getattr(dut, f"{name}_rsp_o")
        self.read_valid = bit_reader(self.h_valid)
        self.read_rsp = bit_reader(self.h_rsp)
        self.ready_probability = [1.0] * NUM_CLIENTS
        self.ready_bits = (1 << NUM_CLIENTS) - 1
        self.ready_log = {}
        self.outstanding = [dict() for _ in range(NUM_CLIENTS)]
        self.free_tags = [list(range(256)) for _ in range(NUM_CLIENTS)]
        self.due = {}
        self.h_ready.value = self.ready_bits
        self.held_low = 0

    def take_tag(self, client):
        tags = self.free_tags[client]
        if not tags:
            return None
        position = self.env.rng.randrange(len(tags))
        tags[position], tags[-1] = tags[-1], tags[position]
        return tags.pop()

    def expect(self, pending):
        self.outstanding[pending.client][pending.tag] = pending
        if pending.expect_fixed or (pending.txn is not None and pending.txn.fixed_latency):
            self.due.setdefault(pending.grant + 5, []).append(pending)

    def sample(self, cycle):
        progress = False
        valid = int(self.read_valid(), 2)
        handshake = valid & self.ready_bits
        if handshake:
            bits = self.read_rsp()
            width = self.cfg.rsp_bits
            for client in range(NUM_CLIENTS):
                if not (handshake >> client) & 1:
                    continue
                # Only the lanes of valid clients need be known
                lane = bits[len(bits) - (client + 1) * width:len(bits) - client * width]
                if not set(lane) <= {"0", "1"}:
                    self.env.fail(f"{self.name} client {client}: response in cycle {cycle} holds unknown bits")
                    continue
                element = int(lane, 2)
                rsp = unpack_response(self.cfg, element)
                pending = self.outstanding[client].pop(rsp.tag, None)
                self.env.responded(self.name, client, rsp, pending, cycle)
                if pending is not None:
                    self.free_tags[client].append(rsp.tag)
            progress = True
        for pending in self.due.pop(cycle, ()):
            if pending.abandoned:
                continue
            if (self.ready_log.get(cycle, 0) >> pending.client) & 1 and pending.rsp_cycle != cycle:
                seen = "no response" if pending.rsp_cycle is None else f"response in cycle {pending.rsp_cycle}"
                self.env.fail(f"{self.name} client {pending.client} tag {pending.tag:#04x} index "
                              f"{pending.index:#x} granted in cycle {pending.grant}: expected its response "
                              f"in cycle {pending.grant + 5} with ready high, saw {seen}")
        return progress

    def drive(self, cycle):
        probabilities = self.ready_probability
        if min(probabilities) >= 1.0:
            bits = ALL_CLIENTS
        else:
            draw = self.env.rng.random
            bits = 0
            for client, probability in enumerate(probabilities):
                if probability >= 1.0 or (probability > 0.0 and draw() < probability):
                    bits |= 1 << client
        if bits != self.ready_bits:
            self.h_ready.value = bits
            self.ready_bits = bits
        if bits != ALL_CLIENTS:
            self.held_low += 1
        self.ready_log[cycle + 1] = bits
        self.ready_log.pop(cycle - 64, None)

    def abandon_all(self):
        for client in range(NUM_CLIENTS):
            for tag, pending in self.outstanding[client].items():
                pending.abandoned = True
                self.free_tags[client].append(tag)
            self.outstanding[client].clear()
        self.due.clear()


class HostPort:
    """Host memory on the cocotbext-axi channel sinks and sources."""

    def __init__(self, env, core):
        self.env = env
        self.core = core
        dut = env.dut
        bus = AxiBus.from_prefix(dut, "m_axi")
        clock, reset = dut.clk_i, dut.rst_ni
        self.ar = AxiARSink(bus.read.ar, clock, reset, reset_active_level=False)
        self.r = AxiRSource(bus.read.r, clock, reset, reset_active_level=False)
        self.aw = AxiAWSink(bus.write.aw, clock, reset, reset_active_level=False)
        self.w = AxiWSink(bus.write.w, clock, reset, reset_active_level=False)
        self.b = AxiBSource(bus.write.b, clock, reset, reset_active_level=False)
        self.sinks = (self.ar, self.aw, self.w)
        self.backpressure = 0.0
        self._task = cocotb.start_soon(self._run())

    def set_backpressure(self, probability):
        """Drop AR, AW and W ready, and R and B valid, at random with this probability."""
        self.backpressure = probability
        rng = random.Random(self.env.rng.random())

        def pauses():
            while True:
                yield rng.random() < probability

        for channel in self.sinks + (self.r, self.b):
            if probability > 0:
                channel.set_pause_generator(pauses())
            else:
                channel.clear_pause_generator()

    def reset(self):
        self.core.reset()
        for channel in self.sinks + (self.r, self.b):
            channel.clear()

    async def _run(self):
        edge = RisingEdge(self.env.dut.clk_i)
        core = self.core
        while True:
            await edge
            if self.env.in_reset:
                continue
            cycle = self.env.cycle
            while not self.ar.empty():
                beat = self.ar.recv_nowait()
                core.accept_ar(cycle, unsigned(beat.arid), unsigned(beat.araddr), unsigned(beat.arlen),
                               unsigned(beat.arsize), unsigned(beat.arburst))
            while not self.aw.empty():
                beat = self.aw.recv_nowait()
                core.accept_aw(cycle, unsigned(beat.awid), unsigned(beat.awaddr), unsigned(beat.awlen),
                               unsigned(beat.awsize), unsigned(beat.awburst))
            while not self.w.empty():
                beat = self.w.recv_nowait()
                core.accept_w(cycle, unsigned(beat.wdata).to_bytes(AXI_DATA_BYTES, "little"),
                              unsigned(beat.wstrb), unsigned(beat.wlast))
            if self.r.count() == 0:
                beat = core.next_r(cycle)
                if beat is not None:
                    axi_id, data, resp, last = beat
                    self.r.send_nowait(AxiRTransaction(rid=axi_id, rdata=int.from_bytes(data, "little"),
                                                       rresp=resp, rlast=int(last)))
            if self.b.count() == 0:
                response = core.next_b(cycle)
                if response is not None:
                    self.b.send_nowait(AxiBTransaction(bid=response[0], bresp=response[1]))


class Env:
    """Clock, reset, clients, host memory, registers, model and checkers."""

    def __init__(self, dut, seed=1, read_latency=(100, 600), write_latency=(100, 600),
                 interleave=True, strict_chains=False, watchdog=2000, name="test", stop_on_error=True,
                 check_known=False):
        self.dut = dut
        self.rising = RisingEdge(dut.clk_i)
        self.check_known = check_known
        self.stop_on_error = stop_on_error
        self.name = name
        self.rng = random.Random(seed)
        self.edge = 0
        self.cycle = -1
        self.in_reset = True
        self.ready_from = None
        self.errors = []
        self.watchdog_bound = watchdog
        self.last_progress = 0
        self.core = HostMemoryCore(rng=random.Random(seed + 7), read_latency=read_latency,
                                   write_latency=write_latency, interleave=interleave)
        self.model = SubsystemModel(self.core.memory.read, strict_chains=strict_chains)
        self.axi = AxiRules(self.model)
        self.axi.fill_listeners.append(self._fill_done)
        self.axi.writeback_listeners.append(self._writeback_done)
        self.requests = {name: CachePort(self, name) for name in CONFIGS}
        self.unlocks = CachePort(self, "qpc", lane="unlock")
        self.responses = {name: ResponsePort(self, name) for name in CONFIGS}
        self.fill_log = []
        self.writeback_log = []
        self.grant_listeners = []
        self.response_listeners = []
        self.figures = []
        self.side_ports = []
        self._idle_inputs()
        self.host = HostPort(self, self.core)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk_i)
        self.registers = Registers(self.apb)
        self._axi_handles()

    # set-up
    def _idle_inputs(self):
        dut = self.dut
        for name in ("xl_req_valid_i", "xl_rsp_ready_i", "db_valid_i", "db_qpn_i", "db_func_i", "xl_req_i"):
            handle = getattr(dut, name, None)
            if handle is not None:
                handle.value = (1 << NUM_CLIENTS) - 1 if name == "xl_rsp_ready_i" else 0

    def _axi_handles(self):
        dut = self.dut
        names = ["arvalid", "arready", "arid", "araddr", "arlen", "rvalid", "rready", "rid", "rresp",
                 "rlast", "awvalid", "awready", "awid", "awaddr", "awlen", "wvalid", "wready", "wdata",
                 "wstrb", "wlast", "bvalid", "bready", "bid", "bresp"]
        self.h_axi = {name: getattr(dut, f"m_axi_{name}") for name in names}
        self.axi_readers = {name: bit_reader(handle) for name, handle in self.h_axi.items()}
        self.quiet_outputs = [getattr(dut, f"{name}_req_ready_o") for name in CONFIGS]
        self.quiet_outputs += [getattr(dut, f"{name}_rsp_valid_o") for name in CONFIGS]
        self.quiet_outputs += [dut.qpc_unlock_ready_o, dut.xl_req_ready_o, dut.xl_rsp_valid_o,
                               dut.db_ready_o, dut.s_apb_pready, dut.irq_o]
        self.quiet_outputs += [self.h_axi[name] for name in ("arvalid", "awvalid", "wvalid", "rready", "bready")]

        # Outputs that must be known in every cycle out of reset, and payloads known while valid
        self.control_outputs = [h for h in self.quiet_outputs if h is not dut.s_apb_pready]
        self.control_outputs += [dut.s_apb_pready]
        self.qualified_outputs = [
            (self.h_axi["arvalid"], [dut.m_axi_arid, dut.m_axi_araddr, dut.m_axi_arlen, dut.m_axi_arsize,
                                     dut.m_axi_arburst]),
            (self.h_axi["awvalid"], [dut.m_axi_awid, dut.m_axi_awaddr, dut.m_axi_awlen, dut.m_axi_awsize,
                                     dut.m_axi_awburst]),
            (self.h_axi["wvalid"], [dut.m_axi_wdata, dut.m_axi_wstrb, dut.m_axi_wlast]),
        ]
        self.response_outputs = [(getattr(dut, f"{name}_rsp_valid_o"), getattr(dut, f"{name}_rsp_o"),
                                  cfg.rsp_bits) for name, cfg in CONFIGS.items()]

    async def start(self, reset_cycles=10):
        # Reset goes low before the first clock edge, so that no edge finds it unknown
        self.dut.rst_ni.value = 0
        self.dut.clk_i.value = 0
        await Timer(CLOCK_NS, unit="ns")
        # The GPI layer toggles the clock, so no Python task wakes on each edge
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns", impl="gpi").start())
        self._tick_task = cocotb.start_soon(self._tick())
        await self.reset(reset_cycles, initial=True)

    async def reset(self, cycles=10, initial=False, keep_presented=False):
        """Assert rst_ni in the middle of a cycle and release it in the middle of a later one."""
        if not initial:
            await Timer(CLOCK_NS * 1000 // 3, unit="ps")
        for port in self.side_ports:
            port.reset(keep_presented=keep_presented)
        self.dut.rst_ni.value = 0
        self.in_reset = True
        self.ready_from = None
        if not initial:
            coverage.lock_reset_event(self.model["qpc"])
        problems = self.model.reset()
        if not initial:
            for problem in problems:
                self.fail(problem)
            coverage.reset_event(self.axi.busy())
        self.axi.reset()
        self.host.reset()
        for port in self.requests.values():
            port.clear(keep_presented=keep_presented)
        self.unlocks.clear(keep_presented=keep_presented)
        for port in self.responses.values():
            port.abandon_all()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.ready_from = self.edge + 2
        while self.cycle < self.ready_from:
            await RisingEdge(self.dut.clk_i)
        self.last_progress = self.cycle

    async def configure(self, bases=None, sizes=None):
        """Program every table base and size over APB, then tell the model."""
        bases = bases or default_bases()
        sizes = sizes or default_sizes()
        for name in CONFIGS:
            await self.registers.set_table(name, bases[name], sizes[name])
            self.model[name].configure(bases[name], sizes[name])

    # per-cycle work
    async def _tick(self):
        edge = self.rising
        read_reset = bit_reader(self.dut.rst_ni)
        while True:
            await edge
            self.edge += 1
            self.cycle = self.edge - 1
            cycle = self.cycle
            reset_low = not int(read_reset(), 2)
            if reset_low or self.ready_from is None or cycle < self.ready_from:
                self.in_reset = True
                self._check_quiet(cycle)
                if not reset_low and self.ready_from is not None and cycle + 1 == self.ready_from:
                    # Present waiting requests in cycle r, the first one out of reset
                    for port in self.requests.values():
                        port.drive(cycle)
                    self.unlocks.drive(cycle)
                    for port in self.responses.values():
                        port.drive(cycle)
                    for port in self.side_ports:
                        port.drive(cycle)
                continue
            self.in_reset = False
            if self.check_known:
                self._check_known(cycle)

            progress = False
            for port in self.requests.values():
                progress |= port.sample(cycle)
            progress |= self.unlocks.sample(cycle)
            for port in self.responses.values():
                progress |= port.sample(cycle)
            progress |= self._sample_axi(cycle)
            for port in self.side_ports:
                progress |= port.sample(cycle)

            for port in self.requests.values():
                port.drive(cycle)
            self.unlocks.drive(cycle)
            for port in self.responses.values():
                port.drive(cycle)
            for port in self.side_ports:
                port.drive(cycle)

            if progress:
                self.last_progress = cycle
            elif cycle - self.last_progress > self.watchdog_bound and self.busy():
                waiting = [txn.describe() for name in CONFIGS for tags in self.model[name].outstanding
                           for txn in tags.values()]
                reads = [(r.cache, hex(r.line)) for r in self.axi.reads_by_id.values()]
                writes = [(w.cache, hex(w.line)) for w in self.axi.writes_by_id.values()]
                presented = [name for name, port in self.requests.items() if port.busy()]
                self.fail(f"watchdog: no grant, response or host transfer for {self.watchdog_bound} "
                          f"cycles with work outstanding (cycle {cycle}); {len(waiting)} requests waiting "
                          f"({'; '.join(waiting[:3])}), host reads {reads[:3]} and write-backs {writes[:3]} in "
                          f"flight, requests not yet granted at {presented}")

    def _check_quiet(self, cycle):
        # The first edge comes before the reset has reached the outputs
        if self.edge < 2:
            return
        for handle in self.quiet_outputs:
            value = handle.value
            if value.is_resolvable and unsigned(value) == 0:
                continue
            self.fail(f"cycle {cycle}: {handle._name} is {value} before the block is out of reset")

    def _check_known(self, cycle):
        dut = self.dut
        unknown = [handle._name for handle in self.control_outputs if not handle.value.is_resolvable]
        for valid, payload in self.qualified_outputs:
            if valid.value.is_resolvable and unsigned(valid.value):
                unknown += [handle._name for handle in payload if not handle.value.is_resolvable]
        for valid, handle, width in self.response_outputs:
            if not valid.value.is_resolvable or not unsigned(valid.value):
                continue
            bits = str(handle.value)
            for client in range(NUM_CLIENTS):
                end = len(bits) - client * width
                if (unsigned(valid.value) >> client) & 1 and not set(bits[end - width:end]) <= {"0", "1"}:
                    unknown.append(f"{handle._name}[{client}]")
        apb_read = all(h.value.is_resolvable and unsigned(h.value) for h in
                       (dut.s_apb_psel, dut.s_apb_penable, dut.s_apb_pready))
        if apb_read and dut.s_apb_pwrite.value.is_resolvable and not unsigned(dut.s_apb_pwrite.value):
            unknown += [h._name for h in (dut.s_apb_pslverr, dut.s_apb_prdata) if not h.value.is_resolvable]
        if unknown:
            self.fail(f"cycle {cycle} (reset ended in cycle {self.ready_from}): unknown value on "
                      f"{', '.join(unknown)}")

    def _sample_axi(self, cycle):
        read = self.axi_readers
        progress = False
        if int(read["arvalid"](), 2) and int(read["arready"](), 2):
            self.axi.ar(cycle, int(read["arid"](), 2), int(read["araddr"](), 2), int(read["arlen"](), 2))
            progress = True
        if int(read["rvalid"](), 2) and int(read["rready"](), 2):
            interleaved = self.axi.stats["interleaved_beats"]
            self.axi.r(cycle, int(read["rid"](), 2), int(read["rresp"](), 2), int(read["rlast"](), 2))
            if self.axi.stats["interleaved_beats"] != interleaved:
                coverage.interleave_event()
            progress = True
        if int(read["awvalid"](), 2) and int(read["awready"](), 2):
            self.axi.aw(cycle, int(read["awid"](), 2), int(read["awaddr"](), 2), int(read["awlen"](), 2))
            progress = True
        if int(read["wvalid"](), 2) and int(read["wready"](), 2):
            data = int(read["wdata"](), 2).to_bytes(AXI_DATA_BYTES, "little")
            self.axi.w(cycle, data, int(read["wstrb"](), 2), int(read["wlast"](), 2))
            progress = True
        if int(read["bvalid"](), 2) and int(read["bready"](), 2):
            self.axi.b(cycle, int(read["bid"](), 2), int(read["bresp"](), 2))
            progress = True
        if self.axi.errors:
            errors, self.axi.errors = self.axi.errors, []
            for error in errors:
                self.fail(f"host port: {error}")
        if self.core.protocol_errors:
            errors, self.core.protocol_errors = self.core.protocol_errors, []
            for error in errors:
                self.fail(f"host port: {error}")
        return progress

    # events
    def granted(self, cache, pending, cycle):
        pending.grant = cycle
        model = self.model[cache]
        try:
            pending.txn = model.grant(pending.client, pending.op, pending.index, pending.tag,
                                      pending.mask, pending.data, cycle, port=pending.port, func=pending.func)
        except ModelError as error:
            self.fail(str(error))
        coverage.grant_event(self, cache, pending)
        self.responses[cache].expect(pending)
        for listener in self.grant_listeners:
            listener(cache, pending)

    def responded(self, cache, client, rsp, pending, cycle):
        if pending is None:
            self.fail(f"{cache} client {client}: response with tag {rsp.tag:#04x} in cycle {cycle} "
                      f"matches no outstanding request")
            return
        pending.rsp_cycle = cycle
        pending.status = rsp.status
        pending.rsp_data = rsp.data
        try:
            self.model[cache].response(client, rsp.tag, rsp.status, rsp.data, cycle)
        except ModelError as error:
            self.fail(str(error))
        coverage.response_event(cache, pending)
        for listener in self.response_listeners:
            listener(cache, pending)

    def _fill_done(self, read):
        self.fill_log.append(read)
        model = self.model[read.cache]
        coverage.fill_event(read, model)
        model.fill_done(read.line, read.first_cycle, read.last_cycle, read.error != 0)

    def _writeback_done(self, write):
        self.writeback_log.append(write)
        coverage.writeback_event(write)
        try:
            self.model[write.cache].writeback_done(write.line, b"".join(write.data), write.last_cycle,
                                                   write.error != 0)
        except ModelError as error:
            self.fail(str(error))

    def fail(self, text):
        self.errors.append(text)
        self.dut._log.error(text)
        if self.stop_on_error or text.startswith("watchdog"):
            raise AssertionError(text)

    # client requests
    def submit(self, cache, client, op, index, mask=0, data=0, not_before=0, expect_fixed=False, lane="req", func=0):
        pending = Pending(cache, client, op, index, mask, data, not_before, expect_fixed, port=lane, func=func)
        port = self.unlocks if lane == "unlock" else self.requests[cache]
        return port.submit(pending)

    def read(self, cache, client, index, **options):
        return self.submit(cache, client, OP_READ, index, **options)

    def write(self, cache, client, index, data, mask=None, **options):
        if mask is None:
            mask = (1 << CONFIGS[cache].entry_bytes) - 1
        return self.submit(cache, client, OP_WRITE, index, mask, data, **options)

    # locks
    def read_lock(self, client, index, **options):
        return self.submit("qpc", client, OP_READ_LOCK, index, **options)

    def write_unlock(self, client, index, data, mask=None, **options):
        if mask is None:
            mask = (1 << CONFIGS["qpc"].entry_bytes) - 1
        return self.submit("qpc", client, OP_WRITE_UNLOCK, index, mask, data, lane="unlock", **options)

    def set_response_ready(self, cache, client, probability):
        self.responses[cache].ready_probability[client] = probability

    def set_all_response_ready(self, probability):
        for port in self.responses.values():
            port.ready_probability = [probability] * NUM_CLIENTS

    def busy(self):
        if any(port.busy() for port in self.requests.values()) or self.unlocks.busy():
            return True
        if any(self.model[name].pending() for name in CONFIGS):
            return True
        if any(port.busy() for port in self.side_ports):
            return True
        return self.axi.busy()

    async def cycles(self, count):
        edge = self.rising
        for _ in range(count):
            await edge

    async def wait_for(self, condition, limit, what):
        edge = self.rising
        start = self.cycle
        while not condition():
            await edge
            if self.cycle - start > limit:
                self.fail(f"{what} did not happen within {limit} cycles")

    async def drain(self, limit=20000):
        """Wait until every request is answered and the host port is idle."""
        await self.wait_for(lambda: not self.busy() and not self.core.reads_in_flight()
                            and not self.core.writes_in_flight(), limit, "draining every request")
        await self.cycles(4)

    # end of test
    async def final_check(self, evict=True, limit=60000, rounds=4):
        """Read back every touched entry, then evict until host memory holds what the model holds."""
        await self.drain(limit)
        for name in CONFIGS:
            model = self.model[name]
            for number, index in enumerate(sorted(model.touched)):
                if index < model.table_size:
                    self.read(name, number % NUM_CLIENTS, index)
        await self.drain(limit)

        # Four misses to a set replace all four ways only while all four are pending
        # together, and misses that wait for a PID or a write-back slot may not be,
        # so sets whose lines still differ from the host are evicted again with new lines.
        if evict:
            for round_number in range(rounds):
                stale = self._stale_lines()
                if not any(stale.values()):
                    break
                for name, lines in stale.items():
                    self._evict_sets(name, lines, round_number)
                await self.drain(limit)
            for name, lines in self._stale_lines().items():
                model = self.model[name]
                for line in lines:
                    held = bytes(self.core.memory.read(model.line_address(line), model.cfg.line_bytes))
                    state = model.lines[line]
                    versions = [number for number, value in enumerate(state.versions) if value == held]
                    written = sum(1 for w in self.writeback_log if w.cache == name and w.line == line)
                    self.fail(f"{name} line {line:#x}: after {rounds} rounds of evicting its set the host holds "
                              f"version {versions or 'none'} of the {len(state.versions) - 1} writes the "
                              f"model applied, not the last; the line was written back {written} times")
        problems = self.model.check_idle()
        for port in self.side_ports:
            problems += port.check_idle()
        for problem in problems:
            self.fail(problem)
        coverage.export("coverage.yml")
        if self.errors:
            raise AssertionError(self.errors[0])

    def _stale_lines(self):
        stale = {}
        for name in CONFIGS:
            model = self.model[name]
            stale[name] = []
            for line in sorted({model.cfg.line_of(index) for index in model.touched if index < model.table_size}):
                expected = model.expected_host(line)
                if expected is None:
                    continue
                if bytes(self.core.memory.read(model.line_address(line), model.cfg.line_bytes)) != expected:
                    stale[name].append(line)
        return stale

    def _evict_sets(self, name, lines, round_number):
        model = self.model[name]
        cfg = model.cfg
        touched_lines = {cfg.line_of(index) for index in model.touched}
        sets = sorted({cfg.set_of_line(line) for line in lines})
        max_tag = (model.table_size >> cfg.offset_bits) // cfg.sets
        spare = [tag for tag in range(max_tag - 1, -1, -1)
                 if all(cfg.line_from(s, tag) not in touched_lines for s in sets)]
        spare = spare[round_number * cfg.ways:(round_number + 1) * cfg.ways]
        if len(spare) < cfg.ways:
            self.fail(f"{name}: table size {model.table_size} leaves no spare lines to evict with")
        for number, set_index in enumerate(sets):
            for way, tag in enumerate(spare):
                index = cfg.line_from(set_index, tag) << cfg.offset_bits
                self.read(name, (number + way) % NUM_CLIENTS, index)

    # helpers for directed tests
    def index_of(self, cache, set_index, tag, offset=0):
        cfg = CONFIGS[cache]
        return (cfg.line_from(set_index, tag) << cfg.offset_bits) | offset

    def line_matcher(self, cache, line):
        """Predicate on host bursts that touch one line of one cache."""
        cfg = CONFIGS[cache]
        start = self.model[cache].line_address(line)
        end = start + cfg.line_bytes

        def match(burst):
            return burst.axi_id >> 7 == cfg.ctx and start <= burst.address < end

        return match

    async def wait_done(self, pendings, limit, what="the responses"):
        # A pending stays done, so the scan resumes at the first one not yet answered
        if not isinstance(pendings, list):
            pendings = list(pendings)
        first = 0

        def all_done():
            nonlocal first
            while first < len(pendings) and pendings[first].done:
                first += 1
            return first == len(pendings)

        await self.wait_for(all_done, limit, what)

    async def warm(self, cache, indices, client=0, limit=5000):
        """Read each index once and wait, so the lines are resident."""
        pendings = [self.read(cache, client, index) for index in indices]
        await self.wait_done(pendings, limit, f"warming {cache}")
        return pendings

    def translation(self):
        """Attach the translation and doorbell drivers, once."""
        if self.xlate is None:
            from xlate_port import Translation
            self.xlate = Translation(self)
            self.side_ports.append(self.xlate)
        return self.xlate

    xlate = None

    def record_figure(self, name, measured, target, unit, passed, note=""):
        figure = {"test": self.name, "figure": name, "measured": measured, "target": target,
                  "unit": unit, "result": "pass" if passed else "miss", "note": note}
        self.figures.append(figure)
        with open("figures.jsonl", "a") as handle:
            handle.write(json.dumps(figure) + "\n")
        self.dut._log.info(f"figure {name}: {measured} {unit}, target {target}, "
                           f"{'pass' if passed else 'miss'}")


def default_bases():
    # Tables 1 GiB apart, each on a 4 KB boundary
    return {name: 0x1_0000_0000 + cfg.ctx * 0x4000_0000 for name, cfg in CONFIGS.items()}


def default_sizes():
    return {"qpc": 1 << 16, "cqc": 1 << 14, "srqc": 1 << 13, "mpt": 1 << 16, "mtt": 1 << 20}

"""Drivers and monitors of the translation ports and the doorbell port."""

from collections import deque

import sb_coverage as coverage
from env import ALL_CLIENTS, bit_reader
from sb_types import NUM_CLIENTS, OP_WRITE, pack_array
from xlate_model import (
    XL_REQ_BITS, XL_RSP_BITS, XlRequest, XlateModel, unpack_xl_response,
)

XL_CLIENT_LIMIT = 4


class XlPending:
    """A translation handed to a client driver, and what became of it."""

    def __init__(self, client, request, not_before=0):
        self.client = client
        self.request = request
        self.not_before = not_before
        self.tag = None
        self.presented = None
        self.accepted = None
        self.rsp_valid = None
        self.rsp_cycle = None
        self.status = None
        self.phys_addr = None
        self.abandoned = False
        self.levels = None
        self.outcomes = None

    @property
    def done(self):
        return self.status is not None

    @property
    def latency(self):
        return None if self.rsp_cycle is None else self.rsp_cycle - self.accepted

    def describe(self):
        r = self.request
        return (f"translation client {self.client} tag {self.tag:#04x} key {r.key:#x} va {r.virt_addr:#x} "
                f"length {r.length} accepted in cycle {self.accepted}")


class XlatePort:
    """Six translation clients: request drivers, response ready and the port rules."""

    def __init__(self, env, model):
        self.env = env
        self.model = model
        dut = env.dut
        self.h_req_valid = dut.xl_req_valid_i
        self.h_req_ready = dut.xl_req_ready_o
        self.h_req = dut.xl_req_i
        self.h_rsp_valid = dut.xl_rsp_valid_o
        self.h_rsp_ready = dut.xl_rsp_ready_i
        self.h_rsp = dut.xl_rsp_o
        self.read_req_ready = bit_reader(self.h_req_ready)
        self.read_rsp_valid = bit_reader(self.h_rsp_valid)
        self.read_rsp = bit_reader(self.h_rsp)
        self.ready_probability = [1.0] * NUM_CLIENTS
        self.ready_bits = (1 << NUM_CLIENTS) - 1
        self.h_rsp_ready.value = self.ready_bits
        self.h_req_valid.value = 0
        self.driven_valid = 0
        self.h_req.value = 0
        self.queues = [deque() for _ in range(NUM_CLIENTS)]
        self.deferred = []
        self.completed = []
        self.peak_walks = 0
        self._clear_state()

    def _clear_state(self):
        self.current = [None] * NUM_CLIENTS
        self.words = [0] * NUM_CLIENTS
        self.valid_bits = 0
        self.outstanding = [dict() for _ in range(NUM_CLIENTS)]
        self.free_tags = [list(range(256)) for _ in range(NUM_CLIENTS)]
        self.held = [None] * NUM_CLIENTS
        self.passed_over = [0] * NUM_CLIENTS

    def submit(self, pending):
        self.queues[pending.client].append(pending)
        return pending

    def busy(self):
        return self.valid_bits != 0 or any(self.queues) or any(self.outstanding)

    def in_flight(self):
        return [p for tags in self.outstanding for p in tags.values()]

    # per cycle
    def sample(self, cycle):
        progress = self._sample_requests(cycle)
        progress |= self._sample_responses(cycle)
        return progress

    def _sample_requests(self, cycle):
        if not self.valid_bits:
            return False
        granted = self.valid_bits & int(self.read_req_ready(), 2)
        self._check_round_robin(cycle, granted)
        if not granted:
            return False
        if bin(granted).count("1") > 1:
            self.env.fail(f"cycle {cycle}: translation ports accepted {granted:06b}, more than one request")
        for client in range(NUM_CLIENTS):
            if not (granted >> client) & 1:
                continue
            pending = self.current[client]
            if len(self.outstanding[client]) >= XL_CLIENT_LIMIT:
                self.env.fail(f"cycle {cycle}: translation client {client} accepted with "
                              f"{len(self.outstanding[client])} responses not yet taken")
            pending.accepted = cycle
            self.outstanding[client][pending.tag] = pending
            self.current[client] = None
            coverage.xlate_accept_event(len(self.outstanding[client]),
                                        sum(1 for p in self.in_flight() if p.rsp_valid is None))
        self.valid_bits &= ~granted
        walks = sum(1 for p in self.in_flight() if p.rsp_valid is None)
        self.peak_walks = max(self.peak_walks, walks)
        return True

    def _check_round_robin(self, cycle, granted):
        # A client that asks and is under its limit is passed over at most once by each other client
        for client in range(NUM_CLIENTS):
            asking = (self.valid_bits >> client) & 1 and len(self.outstanding[client]) < XL_CLIENT_LIMIT
            if not asking or (granted >> client) & 1:
                self.passed_over[client] = 0
            elif granted:
                self.passed_over[client] += 1
                if self.passed_over[client] == NUM_CLIENTS:
                    self.env.fail(f"cycle {cycle}: translation client {client} was passed over "
                                  f"{NUM_CLIENTS} times in a row while it asked under its limit")

    def _sample_responses(self, cycle):
        progress = False
        valid = int(self.read_rsp_valid(), 2)
        if not valid and not any(self.held):
            return False
        bits = self.read_rsp() if valid else ""
        for client in range(NUM_CLIENTS):
            held, self.held[client] = self.held[client], None
            if not (valid >> client) & 1:
                if held is not None:
                    self.env.fail(f"cycle {cycle}: translation client {client} response with tag {held[0]:#04x} "
                                  f"was withdrawn before it was taken")
                continue
            lane = bits[len(bits) - (client + 1) * XL_RSP_BITS:len(bits) - client * XL_RSP_BITS]
            if not set(lane) <= {"0", "1"}:
                self.env.fail(f"cycle {cycle}: translation client {client} response holds unknown bits")
                continue
            rsp = unpack_xl_response(int(lane, 2))
            seen = (rsp["tag"], rsp["status"], rsp["phys_addr"])
            if held is not None and held != seen:
                self.env.fail(f"cycle {cycle}: translation client {client} response changed from tag "
                              f"{held[0]:#04x} status {held[1]} to tag {seen[0]:#04x} status {seen[1]} "
                              f"before it was taken")
            pending = self.outstanding[client].get(rsp["tag"])
            if pending is not None and pending.rsp_valid is None:
                pending.rsp_valid = cycle
            if not (self.ready_bits >> client) & 1:
                self.held[client] = seen
                if held is not None:
                    coverage.xlate_held_event()
                continue
            progress = True
            self._taken(client, rsp, pending, cycle)
        return progress

    def _taken(self, client, rsp, pending, cycle):
        if pending is None:
            self.env.fail(f"cycle {cycle}: translation client {client} got tag {rsp['tag']:#04x}, "
                          f"which no accepted request of its own carries")
            return
        del self.outstanding[client][rsp["tag"]]
        self.free_tags[client].append(rsp["tag"])
        pending.rsp_cycle = cycle
        pending.status = rsp["status"]
        pending.phys_addr = rsp["phys_addr"]
        self.completed.append(pending)
        if pending.status > 7:
            self.env.fail(f"{pending.describe()}: status {pending.status}, which is never returned")
        self.deferred.append(pending)
        self.check_deferred()

    def check_deferred(self, force=False):
        """Check each response once every client write granted before it has its own status."""
        waiting = []
        for pending in self.deferred:
            if not force and self.model.unresolved_writes(pending.rsp_cycle):
                waiting.append(pending)
                continue
            pending.levels = self.model.levels_seen(pending.request, pending.accepted, pending.rsp_cycle)
            problem = self.model.check(pending.request, pending.accepted, pending.rsp_cycle,
                                       pending.status, pending.phys_addr)
            pending.outcomes = self.model.last_outcomes
            coverage.xlate_response_event(pending)
            if problem is not None:
                self.env.fail(f"{pending.describe()}, answered in cycle {pending.rsp_cycle}: {problem}")
        self.deferred = waiting

    def drive(self, cycle):
        changed = False
        queues = self.queues
        for client in range(NUM_CLIENTS) if any(queues) else ():
            if self.current[client] is not None or not queues[client]:
                continue
            head = queues[client][0]
            if head.not_before > cycle + 1:
                continue
            tags = self.free_tags[client]
            head.tag = tags.pop(self.env.rng.randrange(len(tags)))
            head.request.tag = head.tag
            head.presented = cycle + 1
            queues[client].popleft()
            self.current[client] = head
            self.words[client] = head.request.pack()
            self.valid_bits |= 1 << client
            changed = True
        if changed:
            self.h_req.value = pack_array(self.words, XL_REQ_BITS)
        if self.valid_bits != self.driven_valid:
            self.h_req_valid.value = self.valid_bits
            self.driven_valid = self.valid_bits

        probabilities = self.ready_probability
        if min(probabilities) >= 1.0:
            bits = ALL_CLIENTS
        else:
            bits = 0
            for client in range(NUM_CLIENTS):
                probability = probabilities[client]
                if probability >= 1.0 or (probability > 0.0 and self.env.rng.random() < probability):
                    bits |= 1 << client
        if bits != self.ready_bits:
            self.h_rsp_ready.value = bits
            self.ready_bits = bits

    def reset(self, keep_presented=False):
        self.check_deferred(force=True)
        for tags in self.outstanding:
            for pending in tags.values():
                pending.abandoned = True
        for queue in self.queues:
            queue.clear()
        current = self.current if keep_presented else [None] * NUM_CLIENTS
        self._clear_state()
        for client, pending in enumerate(current):
            if pending is not None:
                self.current[client] = pending
                self.words[client] = pending.request.pack()
                self.valid_bits |= 1 << client
                self.free_tags[client].remove(pending.tag)
        self.h_req.value = pack_array(self.words, XL_REQ_BITS)
        self.h_req_valid.value = self.valid_bits
        self.driven_valid = self.valid_bits

    def check_idle(self):
        self.check_deferred(force=True)
        problems = [f"{p.describe()}: no response" for p in self.in_flight()]
        if any(self.queues) or self.valid_bits:
            problems.append("translation requests were never accepted")
        return problems


class DoorbellPort:
    """Doorbell hints: driver, and the ready rule of the port."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.h_valid = dut.db_valid_i
        self.h_ready = dut.db_ready_o
        self.h_qpn = dut.db_qpn_i
        self.h_func = getattr(dut, "db_func_i", None)
        self.read_ready = bit_reader(self.h_ready)
        self.queue = deque()
        self.current = None
        self.current_func = 0
        self.accepted = []
        self.accepted_funcs = []
        self.watching = False
        self.h_valid.value = 0
        self.driven_valid = 0
        self.h_qpn.value = 0
        if self.h_func is not None:
            self.h_func.value = 0

    def hint(self, qpn, not_before=0, func=0):
        if func and self.h_func is None:
            raise AssertionError(f"doorbell hint of function {func}, but sb_top has no db_func_i port")
        self.watching = True
        self.queue.append((qpn, not_before, func))

    def busy(self):
        return self.current is not None or bool(self.queue)

    def sample(self, cycle):
        # Ready is checked from the first hint on, so that tests of translation alone do not depend on it
        ready = int(self.read_ready(), 2)
        if not ready and self.watching:
            self.env.fail(f"cycle {cycle}: db_ready_o is low out of reset")
        if self.current is None or not ready:
            return False
        self.accepted.append((self.current, cycle))
        self.accepted_funcs.append(self.current_func)
        self.env.model["qpc"].hinted.add(self.current)
        coverage.doorbell_event(len(self.accepted))
        self.current = None
        return True

    def drive(self, cycle):
        if self.current is None and self.queue and self.queue[0][1] <= cycle + 1:
            self.current, _, self.current_func = self.queue.popleft()
            self.h_qpn.value = self.current
            if self.h_func is not None:
                self.h_func.value = self.current_func
        valid = int(self.current is not None)
        if valid != self.driven_valid:
            self.h_valid.value = valid
            self.driven_valid = valid

    def reset(self, keep_presented=False):
        self.queue.clear()
        if not keep_presented:
            self.current = None
            self.h_valid.value = 0
            self.driven_valid = 0

    def check_idle(self):
        return ["doorbell hints were never accepted"] if self.busy() else []


class Translation:
    """The translation unit as the testbench sees it: model, ports and the host-read rules."""

    def __init__(self, env):
        self.env = env
        self.model = XlateModel(env.model, env.core.memory.read)
        self.port = XlatePort(env, self.model)
        self.doorbell = DoorbellPort(env)
        env.grant_listeners.append(self._client_grant)
        env.response_listeners.append(self._client_response)
        env.axi.internal_readers.append(self._walk_read)

    def _client_grant(self, cache, pending):
        read = self.env.axi.reads_by_line.get((cache, pending.index >> self.env.model[cache].cfg.offset_bits))
        if read is not None and pending.txn is not None and pending.txn.early is None:
            state = self.env.model[cache].lines.get(read.line)
            if state is not None and read.first_cycle in state.internal_reads:
                coverage.internal_merge_event(cache)
        if cache in ("mpt", "mtt") and pending.op == OP_WRITE and pending.txn is not None and pending.txn.early is None:
            self.model.client_write(cache, pending.index, pending.grant, pending.mask, pending.data, pending)

    def _client_response(self, cache, pending):
        if cache in ("mpt", "mtt") and self.port.deferred:
            self.port.check_deferred()

    def _walk_read(self, cache, line, cycle):
        walks = [p for p in self.port.in_flight() if p.rsp_valid is None or p.rsp_valid >= cycle]
        if cache == "mpt":
            return "walk" if any(p.request.mpt_index == line for p in walks) else None
        if cache != "mtt":
            return None
        seen = set(self.model.walked_mtt_lines)
        for pending in self.port.in_flight() + self.port.deferred:
            end = cycle if pending.rsp_valid is None else min(cycle, pending.rsp_valid)
            seen |= self.model.mtt_lines_of(pending.request, pending.accepted, end)
        if line in seen:
            return "walk"

        # Next-line prefetch after two lines in a row, from walks or client reads
        if {line - 1, line - 2} <= seen | self.env.model["mtt"].read_lines:
            return "prefetch"
        return None

    # requests
    def translate(self, client, key, pd, access, virt_addr, length, not_before=0, func=0):
        request = XlRequest(key, pd, access, virt_addr, length, func=func)
        return self.port.submit(XlPending(client, request, not_before))

    def hint(self, qpn, not_before=0, func=0):
        self.doorbell.hint(qpn, not_before, func)

    def set_response_ready(self, client, probability):
        self.port.ready_probability[client] = probability

    # side-port interface of the environment
    def sample(self, cycle):
        reads = self.env.axi.internal_reads
        for cache, _, _, kind in reads[self.reads_seen:]:
            if kind == "prefetch":
                coverage.prefetch_read_event(cache)
        self.reads_seen = len(reads)
        return self.port.sample(cycle) | self.doorbell.sample(cycle)

    reads_seen = 0

    def drive(self, cycle):
        self.port.drive(cycle)
        self.doorbell.drive(cycle)

    def busy(self):
        return self.port.busy() or self.doorbell.busy()

    def reset(self, keep_presented=False):
        self.port.reset(keep_presented)
        self.doorbell.reset(keep_presented)
        self.model.reset()

    def check_idle(self):
        return self.port.check_idle() + self.doorbell.check_idle()

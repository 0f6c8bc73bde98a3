"""Unit tests of the response router against rsp_router_model.

The testbench plays the front end (grants within the credits and the skip
rule), the tag pipeline (credit returns at S3, S5 responses at t+5), the
release engine with its line RAM, and the clients with random ready.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from rsp_router_model import NUM_REQUESTERS, ModelError, RouterModel

DATA_MASK = 0x3F
NUM_PIDS = 64


def lane(bits, index, width):
    """Element of a packed array read as a bit string, which may hold X elsewhere."""
    end = len(bits) - index * width
    return int(bits[end - width:end], 2)


class RouterEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = RouterModel(data_mask=DATA_MASK)
        self.cycle = 0
        self.pipeline = {}
        self.free_pids = list(range(NUM_PIDS))
        self.line_ram = {}
        self.drained = None
        self.serial = 0
        self.bubbles = 0
        self.delivered = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        for name in ("grant_valid_i", "grant_requester_i", "credit_ret_valid_i", "credit_ret_requester_i",
                     "s5_valid_i", "s5_requester_i", "s5_tag_i", "s5_status_i", "s5_data_i",
                     "rel_valid_i", "rel_requester_i", "rel_pid_i", "rel_tag_i", "rel_status_i", "rel_data_i",
                     "spill_rd_ready_i", "spill_tag_i", "spill_status_i", "spill_data_i", "rsp_ready_i"):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def new_rsp(self):
        self.serial += 1
        return (self.rng.randrange(256), self.rng.randrange(6), self.serial)

    async def step(self, grant_p, rel_p, ret_p, ready_p, spill_p):
        dut = self.dut
        model = self.model
        await FallingEdge(dut.clk_i)
        self.cycle += 1

        # Requests granted three and five cycles ago
        credit_ret = None
        s5 = None
        decided = self.pipeline.pop(self.cycle - 3, None)
        if decided is not None and self.rng.random() < ret_p:
            credit_ret = decided
            self.pipeline.pop(("s5", self.cycle + 2), None)
        answered = self.pipeline.pop(("s5", self.cycle), None)
        if answered is not None:
            s5 = (answered, self.new_rsp())

        # Release and grant
        rel = None
        if self.free_pids and self.rng.random() < rel_p:
            pid = self.free_pids.pop(self.rng.randrange(len(self.free_pids)))
            rel = (self.rng.randrange(NUM_REQUESTERS), pid, self.new_rsp())
        grant = None
        if self.rng.random() < grant_p:
            s5_here = s5[0] if s5 is not None else None
            allowed = [r for r in range(NUM_REQUESTERS)
                       if model.credit_ok(r) and not model.skip_grant(r, s5_here == r)]
            if allowed:
                grant = self.rng.choice(allowed)
                self.pipeline[self.cycle] = grant
                self.pipeline[("s5", self.cycle + 5)] = grant
        ready = 0
        for r in range(NUM_REQUESTERS):
            ready |= int(self.rng.random() < ready_p[r]) << r

        dut.grant_valid_i.value = grant is not None
        dut.grant_requester_i.value = grant or 0
        dut.credit_ret_valid_i.value = credit_ret is not None
        dut.credit_ret_requester_i.value = credit_ret or 0
        dut.s5_valid_i.value = s5 is not None
        if s5 is not None:
            dut.s5_requester_i.value = s5[0]
            dut.s5_tag_i.value, dut.s5_status_i.value, dut.s5_data_i.value = s5[1]
        dut.rel_valid_i.value = rel is not None
        if rel is not None:
            dut.rel_requester_i.value = rel[0]
            dut.rel_pid_i.value = rel[1]
            dut.rel_tag_i.value, dut.rel_status_i.value, dut.rel_data_i.value = rel[2]
        if self.drained is not None:
            dut.spill_tag_i.value, dut.spill_status_i.value, dut.spill_data_i.value = self.drained[1]
        spill_ready = self.rng.random() < spill_p
        dut.spill_rd_ready_i.value = spill_ready
        dut.rsp_ready_i.value = ready

        await ReadOnly()
        for r in range(NUM_REQUESTERS):
            s5_here = s5 is not None and s5[0] == r
            if int(dut.credit_ok_o.value[r]) != model.credit_ok(r):
                raise ModelError(f"cycle {self.cycle}: credit_ok of {r} is {dut.credit_ok_o.value[r]}")
            if int(dut.skip_grant_o.value[r]) != model.skip_grant(r, s5_here):
                raise ModelError(f"cycle {self.cycle}: skip_grant of {r} is {dut.skip_grant_o.value[r]}")
        rel_accepted = False
        if rel is not None:
            rel_accepted = bool(int(dut.rel_accept_o.value))
            if rel_accepted != model.accepts(rel[0]):
                raise ModelError(f"cycle {self.cycle}: release to {rel[0]} accepted {rel_accepted}, "
                                 f"model {model.accepts(rel[0])} with {model.used[rel[0]]} credits in use")
            if rel_accepted:
                self.free_pids.append(rel[1])
            else:
                self.line_ram[rel[1]] = rel[2]

        if self.drained is not None:
            if not int(dut.spill_done_o.value) or int(dut.spill_done_pid_o.value) != self.drained[0]:
                raise ModelError(f"cycle {self.cycle}: no spill done for PID {self.drained[0]}")
            self.free_pids.append(self.drained[0])
            self.drained = None
        elif int(dut.spill_done_o.value):
            raise ModelError(f"cycle {self.cycle}: spill done with no drain")
        drain = None
        drainable = model.drainable()
        if int(dut.spill_rd_valid_o.value) != bool(drainable):
            raise ModelError(f"cycle {self.cycle}: drain valid {dut.spill_rd_valid_o.value}, model {drainable}")
        if drainable and spill_ready:
            pid = int(dut.spill_rd_pid_o.value)
            owners = [r for r in drainable if model.spill[r][0][0] == pid]
            if not owners:
                raise ModelError(f"cycle {self.cycle}: drain of PID {pid}, which heads no drainable queue")
            drain = (owners[0], pid)
            self.drained = (pid, self.line_ram.pop(pid))

        valid = int(dut.rsp_valid_o.value)
        tags = str(dut.rsp_tag_o.value)
        statuses = str(dut.rsp_status_o.value)
        datas = str(dut.rsp_data_o.value)
        ports = []
        for r in range(NUM_REQUESTERS):
            if (valid >> r) & 1:
                ports.append((True, (lane(tags, r, 8), lane(statuses, r, 4), lane(datas, r, 64))))
                if (ready >> r) & 1:
                    self.delivered += 1
            else:
                ports.append((False, None))
                if model.fifo[r]:
                    self.bubbles += 1
        model.step(grant, credit_ret, s5, rel, rel_accepted, drain, ready, ports)

    async def run(self, cycles, grant_p, rel_p, ret_p, ready_p, spill_p):
        for _ in range(cycles):
            await self.step(grant_p, rel_p, ret_p, ready_p, spill_p)

    async def finish(self, limit=200):
        """Stop new work, take every response, and expect the router to empty."""
        for _ in range(limit):
            if self.model.idle() and not self.pipeline and self.drained is None:
                break
            await self.step(0.0, 0.0, 0.5, [1.0] * NUM_REQUESTERS, 1.0)
        else:
            raise ModelError(f"router not empty after {limit} cycles: {self.model.fifo}, {self.model.spill}")
        await FallingEdge(self.dut.clk_i)
        for name in ("grant_valid_i", "credit_ret_valid_i", "s5_valid_i", "rel_valid_i"):
            getattr(self.dut, name).value = 0
        await ReadOnly()
        if int(self.dut.rsp_valid_o.value) != 0 or int(self.dut.spill_rd_valid_o.value) != 0:
            raise ModelError(f"router still offers responses when empty: {self.dut.rsp_valid_o.value}")


async def run_mix(dut, seed, ready_p, cycles=3000, grant_p=0.8):
    env = RouterEnv(dut, seed)
    await env.start()
    await env.run(cycles, grant_p=grant_p, rel_p=0.5, ret_p=0.5, ready_p=ready_p, spill_p=0.7)
    await env.finish()
    dut._log.info(f"{env.delivered} responses taken, {env.bubbles} port cycles with a response queued but not shown")
    return env


@cocotb.test()
async def test_router_backpressure(dut):
    """Clients that take responses a third of the time: FIFOs fill, releases spill and drain."""
    env = await run_mix(dut, 1, [0.3] * NUM_REQUESTERS)
    assert env.delivered > 1000


@cocotb.test()
async def test_router_mixed_clients(dut):
    """Some clients always ready, some seldom, so several ports read the RAMs at once."""
    env = await run_mix(dut, 2, [1.0, 0.9, 0.5, 0.2, 1.0, 0.7, 1.0, 0.1, 0.6])
    assert env.delivered > 1000


@cocotb.test()
async def test_router_ready_clients(dut):
    """Releases to ready clients with no hits on their ports are at the port in the next cycle."""
    env = await run_mix(dut, 3, [1.0] * NUM_REQUESTERS, grant_p=0.0)
    assert env.delivered > 1000
    assert env.bubbles == 0, f"{env.bubbles} port cycles with a queued response not shown"

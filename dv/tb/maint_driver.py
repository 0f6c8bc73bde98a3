"""Driver side of the maintenance command queue, and what the model makes of each command."""

from dataclasses import dataclass

import sb_coverage as coverage
from sb_model import NOT_CONFIGURED
from sb_types import CONFIGS, OP_FLUSH, OP_FORCE_UNLOCK, OP_INVALIDATE, OP_WRITEBACK, ST_HOST_ERR, ST_OK


@dataclass
class Queued:
    """A command written to the queue, with the model's record of it."""
    cache: str
    op: int
    first: int
    last: int
    command: object
    started: int
    written: int = None
    status: int = None
    done_cycle: int = None
    epoch: int = None
    number: int = 0


class MaintDriver:
    """Queues commands through MAINT_FIRST, MAINT_LAST and MAINT_CMD, and follows them through MAINT_STATUS."""

    def __init__(self, env):
        self.env = env
        self.registers = env.registers
        self.queued = []
        self.issued = 0
        self.epoch = env.ready_from

    def _field(self, value, name):
        regs = self.registers
        return (value & regs.address(f"{name}_MASK")) >> regs.address(f"{name}_SHIFT")

    def _check_epoch(self):
        # A reset empties the queue and clears DONE, and a command written during reset belongs to the next epoch
        current = self.env.ready_from
        if current is None:
            if self.epoch != "reset":
                self.epoch = "reset"
                self.issued = 0
        elif self.epoch == "reset":
            self.epoch = current
        elif self.epoch != current:
            self.epoch = current
            self.issued = 0

    def command_word(self, cache, op, first, last):
        regs = self.registers
        if op == OP_INVALIDATE:
            name = "SB_MAINT_OP_INVALIDATE" if last == first else "SB_MAINT_OP_INVALIDATE_RANGE"
        else:
            name = {OP_WRITEBACK: "SB_MAINT_OP_WRITE_BACK_ALL", OP_FLUSH: "SB_MAINT_OP_FLUSH_ALL",
                    OP_FORCE_UNLOCK: "SB_MAINT_OP_FORCE_UNLOCK"}[op]
        cache_number = regs.address(f"SB_CACHE_{cache.upper()}") if isinstance(cache, str) else cache
        return regs.address(name) | (cache_number << regs.address("SB_MAINT_CMD_CACHE_SHIFT"))

    async def write_command(self, word, first=0, last=0, error_expected=False, setup=True):
        """Write MAINT_FIRST, MAINT_LAST and then MAINT_CMD. Returns the cycle the writes began."""
        regs = self.registers
        self._check_epoch()
        started = self.env.cycle
        if setup:
            await regs.write_at(regs.address("SB_MAINT_FIRST"), first)
            await regs.write_at(regs.address("SB_MAINT_LAST"), last)
            started = self.env.cycle
        await regs.write_at(regs.address("SB_MAINT_CMD"), word, error_expected=error_expected)
        return started

    async def issue(self, cache, op, first=0, last=None, setup=True):
        """Queue a command and tell the model where its place in the line order begins."""
        last = first if last is None else last
        model = self.env.model[cache]
        started = await self.write_command(self.command_word(cache, op, first, last), first, last, setup=setup)
        command = model.command_queued(op, first, last, started)
        self.issued += 1
        queued = Queued(cache, op, first, last, command, started, self.env.cycle, epoch=self.env.ready_from)
        queued.number = self.issued
        self.queued.append(queued)
        coverage.maint_issue_event(cache, op, self._busy_lines(model, command), first, last)
        return queued

    def _busy_lines(self, model, command):
        states = [model.lines.get(line) for line in command.lines]
        return sum(1 for state in states if state is not None and (state.effect or state.deferred))

    async def invalidate(self, cache, first, last=None):
        return await self.issue(cache, OP_INVALIDATE, first, last)

    async def writeback_all(self, cache):
        return await self.issue(cache, OP_WRITEBACK)

    async def flush_all(self, cache):
        return await self.issue(cache, OP_FLUSH)

    async def force_unlock(self, qpn):
        return await self.issue("qpc", OP_FORCE_UNLOCK, qpn)

    # completion
    async def status(self):
        """MAINT_STATUS as a dict of its fields."""
        value = await self.registers.read("SB_MAINT_STATUS")
        regs = self.registers
        return {"done": self._field(value, "SB_MAINT_STATUS_DONE"), "last": self._field(value, "SB_MAINT_STATUS_LAST"),
                "count": self._field(value, "SB_MAINT_STATUS_COUNT"),
                "full": bool(value & regs.address("SB_MAINT_STATUS_FULL")),
                "busy": bool(value & regs.address("SB_MAINT_STATUS_BUSY")), "raw": value}

    def result(self, last):
        regs = self.registers
        return {regs.address("SB_MAINT_LAST_OK"): ST_OK, regs.address("SB_MAINT_LAST_HOST_ERR"): ST_HOST_ERR,
                regs.address("SB_MAINT_LAST_NOT_CONFIGURED"): NOT_CONFIGURED}.get(last, last)

    async def completed(self, queued):
        """Whether the command has completed, from one read of MAINT_STATUS."""
        self._check_epoch()
        status = await self.status()
        behind = (self.issued - status["done"]) % 256
        return (self.issued - queued.number) >= behind, status

    async def wait(self, queued, limit=20000, poll=4):
        """Poll MAINT_STATUS until the command has completed, and hand its status to the model.

        The status is that of the last completed command, so it is known only
        when no later command completed before the poll saw this one.
        """
        env = self.env
        start = env.cycle
        while True:
            done, status = await self.completed(queued)
            if done:
                break
            if env.cycle - start > limit:
                env.fail(f"{queued.command.describe()}: not complete within {limit} cycles "
                         f"(MAINT_STATUS {status['raw']:#010x})")
                return None
            await env.cycles(poll)
        queued.done_cycle = env.cycle
        if (self.issued - status["done"]) % 256 == self.issued - queued.number:
            queued.status = self.result(status["last"])
        for problem in env.model[queued.cache].command_done(queued.command, queued.status, env.cycle):
            env.fail(problem)
        coverage.maint_done_event(queued.cache, queued.op, queued.status, queued.first, queued.last)
        return queued.status

    async def wait_all(self, limit=20000):
        for queued in [q for q in self.queued if q.done_cycle is None and q.epoch == self.env.ready_from]:
            await self.wait(queued, limit)

    def host_problems(self, queued):
        return self.env.model[queued.cache].host_problems(queued.command)


async def invalidate_with_probe(env, maint, cache, line, client=5, limit=400):
    """Invalidate the line before line and then line in one range, and return once the first one's drop is seen.

    The grant of an invalidate is internal. The line before must be resident
    and clean, so client reads of it hit at t+5 until its invalidate has been
    granted, and the first read that misses dates that grant. The range issues
    its next line at the next grant the engine gets. Returns the command and
    the grant cycle of that first missing read.
    """
    cfg = CONFIGS[cache]
    probe = (line - 1) << cfg.offset_bits
    await env.warm(cache, [probe], client=client)
    command = await maint.invalidate(cache, probe, ((line + 1) << cfg.offset_bits) - 1)
    start = env.cycle
    while True:
        read = env.read(cache, client, probe)
        await env.wait_for(lambda: read.grant is not None and (read.done or env.cycle > read.grant + 5), 200,
                           "a read of the probe line")
        if read.latency != 5:
            return command, read.grant
        if env.cycle - start > limit:
            env.fail(f"{cache}: line {line - 1:#x} was still cached {limit} cycles after its invalidate was written")

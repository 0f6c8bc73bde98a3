"""Driver side of the maintenance command queue, and what the model makes of each command."""

from dataclasses import dataclass

import sb_coverage as coverage
from sb_types import CONFIGS, OP_FLUSH, OP_FORCE_UNLOCK, OP_INVALIDATE, OP_WRITEBACK, ST_HOST_ERR, ST_OK

MAINT_CLASS_BIT = 4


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


class MaintDriver:
    def __init__(self, env):
        self.env = env
        self.registers = env.registers
        self.queued = []

    # command words
    def _words(self, cache, op, first, last):
        regs = self.registers
        kind = {OP_INVALIDATE: "SB_MAINT_OP_INVALIDATE", OP_WRITEBACK: "SB_MAINT_OP_WRITEBACK",
                OP_FLUSH: "SB_MAINT_OP_FLUSH", OP_FORCE_UNLOCK: "SB_MAINT_OP_FORCE_UNLOCK"}[op]
        command = (regs.address(kind) << regs.address("SB_MAINT_CMD_OP_SHIFT")) | \
                  (regs.address(f"SB_CACHE_{cache.upper()}") << regs.address("SB_MAINT_CMD_CACHE_SHIFT"))
        return [("SB_MAINT_FIRST_INDEX", first), ("SB_MAINT_LAST_INDEX", last), ("SB_MAINT_CMD", command)]

    async def write_command(self, cache, op, first=0, last=None, error_expected=False):
        """Write the command registers; the last write queues the command. Returns the cycle it started."""
        last = first if last is None else last
        started = self.env.cycle
        for name, value in self._words(cache, op, first, last):
            await self.registers.write_at(self.registers.address(name), value,
                                          error_expected=error_expected and name == "SB_MAINT_CMD")
        return started

    async def issue(self, cache, op, first=0, last=None):
        """Queue a command and tell the model where its place in the line order begins."""
        last = first if last is None else last
        started = await self.write_command(cache, op, first, last)
        model = self.env.model[cache]
        command = model.command_queued(op, first, last, started)
        queued = Queued(cache, op, first, last, command, started, self.env.cycle, epoch=self.env.ready_from)
        self.queued.append(queued)
        coverage.maint_issue_event(cache, op, self._busy_lines(model, command))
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
    async def completion(self):
        """(completed count, status of the last completed command), as the status register reads now."""
        value = await self.registers.read("SB_MAINT_STATUS")
        regs = self.registers
        done = (value & regs.address("SB_MAINT_STATUS_DONE_MASK")) >> regs.address("SB_MAINT_STATUS_DONE_SHIFT")
        status = (value & regs.address("SB_MAINT_STATUS_RESULT_MASK")) >> \
            regs.address("SB_MAINT_STATUS_RESULT_SHIFT")
        return done, status

    async def pending(self):
        value = await self.registers.read("SB_MAINT_STATUS")
        regs = self.registers
        return (value & regs.address("SB_MAINT_STATUS_PENDING_MASK")) >> \
            regs.address("SB_MAINT_STATUS_PENDING_SHIFT")

    async def idle(self):
        return await self.pending() == 0

    async def wait(self, queued, limit=20000):
        """Poll until every command up to this one has completed, and hand the status to the model."""
        env = self.env
        start = env.cycle
        while not await self.idle():
            if env.cycle - start > limit:
                env.fail(f"{queued.command.describe()}: not complete within {limit} cycles")
                return None
            await env.cycles(8)
        _, status = await self.completion()
        queued.status = {self.registers.address("SB_MAINT_RESULT_OK"): ST_OK,
                         self.registers.address("SB_MAINT_RESULT_HOST_ERR"): ST_HOST_ERR}.get(status, status)
        queued.done_cycle = env.cycle
        for problem in env.model[queued.cache].command_done(queued.command, queued.status, env.cycle):
            env.fail(problem)
        coverage.maint_done_event(queued.cache, queued.op, queued.status)
        return queued.status

    def host_problems(self, queued):
        return self.env.model[queued.cache].host_problems(queued.command)

    def lines_of(self, cache, first, last):
        cfg = CONFIGS[cache]
        return sorted({cfg.line_of(index) for index in range(first, last + 1)})

"""Cycle model of the prefetcher.

The rules are those of the interface's Prefetcher section (eight-entry hint
queue that drops when full, next-line prefetch from the last four MTT lines)
with the choices and stage timing that the architecture's Prefetcher section
fixes: distinct lines in the stream table, newest first; only a read that
brings a new line into the table makes a candidate; no prefetch of a line
that is in the table or among the last four lines queued; a read register, a
table stage and a filter stage ahead of the four-entry MTT queue, whose head
is offered only after a cycle in which no other requester asked for MTT and
then stays offered until granted. A QPC prefetch carries the function of its
hint, and an MTT prefetch that of the read of line k that queued line k+1.
"""

from collections import deque

OP_PREFETCH = 4
INDEX_BITS = 24
OFFSET_BITS = 3
LINE_MAX = (1 << (INDEX_BITS - OFFSET_BITS)) - 1

HINT_DEPTH = 8
STREAM_LINES = 4
MTT_DEPTH = 4
RECENT_LINES = 4


class PrefetchModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.hints = deque()
        self.seen = None
        self.stream = []
        self.candidate = None
        self.recent = []
        self.mtt = deque()
        self.busy = False
        self.offered = False

    # Outputs of the current cycle, from state only
    def qpc_request(self):
        return self.hints[0][0] if self.hints else None

    def qpc_func(self):
        return self.hints[0][1] if self.hints else None

    def mtt_request(self):
        if self.mtt and (not self.busy or self.offered):
            return self.mtt[0][0] << OFFSET_BITS
        return None

    def mtt_func(self):
        return self.mtt[0][1] if self.mtt_request() is not None else None

    def candidate_passes(self):
        return self.candidate is not None and self.candidate[0] not in self.recent

    def hint_drop(self, db_valid):
        return db_valid and len(self.hints) == HINT_DEPTH

    def mtt_drop(self):
        return self.candidate_passes() and len(self.mtt) == MTT_DEPTH

    def step(self, db_valid, db_qpn, read_valid, read_index, qpc_ready, mtt_ready, busy, db_func=0, read_func=0):
        """Advance one clock edge with the inputs of the cycle that ends there."""
        # Hint queue, full decided before this cycle's pop
        hint_full = len(self.hints) == HINT_DEPTH
        if self.hints and qpc_ready:
            self.hints.popleft()
        if db_valid and not hint_full:
            self.hints.append((db_qpn, db_func))

        # Filter stage and MTT queue
        mtt_full = len(self.mtt) == MTT_DEPTH
        push = self.candidate_passes() and not mtt_full
        offered = self.mtt_request() is not None
        self.offered = offered and not mtt_ready
        self.busy = bool(busy)
        if offered and mtt_ready:
            self.mtt.popleft()
        if push:
            self.mtt.append(self.candidate)
            self.recent = ([self.candidate[0]] + self.recent)[:RECENT_LINES]

        # Table stage
        candidate = None
        if self.seen is not None:
            line, func = self.seen
            if (line > 0 and line < LINE_MAX and line not in self.stream and (line - 1) in self.stream
                    and (line + 1) not in self.stream):
                candidate = (line + 1, func)
            if line in self.stream:
                self.stream.remove(line)
            self.stream = ([line] + self.stream)[:STREAM_LINES]
        self.candidate = candidate

        # Read register
        self.seen = (read_index >> OFFSET_BITS, read_func) if read_valid else None

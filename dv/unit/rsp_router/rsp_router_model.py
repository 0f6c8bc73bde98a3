"""Reference of one response router: credits, spill queues and FIFO order.

The rules are those of the interface (Response credits, Arbitration): a
grant takes a credit, which comes back when the response leaves the port or
at S3 for a request with no S5 response; a released response enters only
while two credits are free and nothing of its client waits in the line RAM,
and otherwise waits there and enters later, oldest first; an S5 response owns
its port and joins the FIFO when ready is low. Within one cycle a released or
drained response enters ahead of the S5 response, as the architecture says.
"""

from collections import deque

NUM_REQUESTERS = 9


class ModelError(Exception):
    pass


class RouterModel:
    def __init__(self, depth=4, data_mask=0x3F):
        self.depth = depth
        self.data_mask = data_mask
        self.used = [0] * NUM_REQUESTERS
        self.fifo = [deque() for _ in range(NUM_REQUESTERS)]
        self.spill = [deque() for _ in range(NUM_REQUESTERS)]
        self.arriving = None

    def has_data(self, requester):
        return (self.data_mask >> requester) & 1

    def seen(self, requester, rsp):
        """A response as the port shows it: requesters without data get none."""
        tag, status, data = rsp
        return (tag, status, data if self.has_data(requester) else 0)

    def credit_ok(self, requester):
        return self.used[requester] < self.depth

    def accepts(self, requester):
        arriving = self.arriving is not None and self.arriving[0] == requester
        return self.used[requester] < self.depth - 1 and not self.spill[requester] and not arriving

    def skip_grant(self, requester, s5_here):
        return s5_here and bool(self.fifo[requester] or self.spill[requester])

    def drainable(self):
        return [r for r in range(NUM_REQUESTERS) if self.spill[r] and self.used[r] < self.depth - 1]

    def step(self, grant, credit_ret, s5, rel, rel_accepted, drain, ready, ports):
        """Apply one cycle. Each event is None or a tuple, ports is (valid, rsp) per requester."""
        for r in range(NUM_REQUESTERS):
            valid, rsp = ports[r]
            s5_here = s5 is not None and s5[0] == r
            if s5_here:
                if not valid or rsp != self.seen(r, s5[1]):
                    raise ModelError(f"port {r} does not carry its S5 response {s5[1]}: valid {valid}, {rsp}")
            elif valid:
                if not self.fifo[r]:
                    raise ModelError(f"port {r} is valid with nothing queued: {rsp}")
                if rsp != self.fifo[r][0]:
                    raise ModelError(f"port {r} gave {rsp}, the oldest queued is {self.fifo[r][0]}")
            leave = valid and (ready >> r) & 1
            if leave:
                self.used[r] -= 1
                if not s5_here:
                    self.fifo[r].popleft()

        if self.arriving is not None:
            r, rsp = self.arriving
            self.fifo[r].append(self.seen(r, rsp))
            self.arriving = None
        if rel is not None:
            r, pid, rsp = rel
            if rel_accepted:
                self.used[r] += 1
                self.fifo[r].append(self.seen(r, rsp))
            else:
                self.spill[r].append((pid, rsp))
        if s5 is not None and not (ready >> s5[0]) & 1:
            self.fifo[s5[0]].append(self.seen(s5[0], s5[1]))

        if grant is not None:
            self.used[grant] += 1
        if credit_ret is not None:
            self.used[credit_ret] -= 1
        if drain is not None:
            r, pid = drain
            head_pid, rsp = self.spill[r].popleft()
            if head_pid != pid:
                raise ModelError(f"drain of PID {pid} for {r}, the oldest spilled is PID {head_pid}")
            self.used[r] += 1
            self.arriving = (r, rsp)
        for r in range(NUM_REQUESTERS):
            if len(self.fifo[r]) > self.depth:
                raise ModelError(f"requester {r} has {len(self.fifo[r])} responses queued")

    def idle(self):
        return self.arriving is None and not any(self.fifo) and not any(self.spill)

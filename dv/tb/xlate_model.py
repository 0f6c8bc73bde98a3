"""Reference model of the translation unit over the entry images of the MPT and MTT caches."""

from dataclasses import dataclass

from sb_types import CONFIGS, ST_HOST_ERR, ST_OK, ST_POISONED, ST_RANGE_ERR

XL_OK = 0
XL_INVALID_KEY = 1
XL_PD_MISMATCH = 2
XL_ACCESS_DENIED = 3
XL_OUT_OF_BOUNDS = 4
XL_NOT_PRESENT = 5
XL_HOST_ERR = 6
XL_POISONED = 7

XL_STATUS_NAMES = {XL_OK: "OK", XL_INVALID_KEY: "INVALID_KEY", XL_PD_MISMATCH: "PD_MISMATCH",
                   XL_ACCESS_DENIED: "ACCESS_DENIED", XL_OUT_OF_BOUNDS: "OUT_OF_BOUNDS",
                   XL_NOT_PRESENT: "NOT_PRESENT", XL_HOST_ERR: "HOST_ERR", XL_POISONED: "POISONED"}

# Cache status of a walk read, mapped per cache
FROM_MPT = {ST_RANGE_ERR: XL_INVALID_KEY, ST_HOST_ERR: XL_HOST_ERR, ST_POISONED: XL_POISONED}
FROM_MTT = {ST_RANGE_ERR: XL_NOT_PRESENT, ST_HOST_ERR: XL_HOST_ERR, ST_POISONED: XL_POISONED}

# xl_req_t and xl_rsp_t, least significant field last
XL_REQ_FIELDS = (("func", 6), ("tag", 8), ("key", 32), ("pd", 24), ("access", 4), ("virt_addr", 64), ("length", 32))
XL_RSP_FIELDS = (("tag", 8), ("status", 4), ("phys_addr", 64))
XL_REQ_BITS = sum(width for _, width in XL_REQ_FIELDS)
XL_RSP_BITS = sum(width for _, width in XL_RSP_FIELDS)

MPT_FIELDS = {"valid": (0, 1), "key": (1, 32), "pd": (33, 24), "access": (57, 4), "levels": (61, 2),
              "page_shift": (63, 5), "virt_base": (68, 64), "length": (132, 64), "mtt_index": (196, 24),
              "phys_base": (220, 64)}

INDEX_LIMIT = 1 << 24
ADDRESS_MASK = (1 << 64) - 1

# At most this many values of one entry are followed when writes of unknown outcome overlap
VALUE_LIMIT = 256


def pack_fields(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack_fields(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def mpt_entry(**values):
    entry = 0
    for name, (position, width) in MPT_FIELDS.items():
        entry |= (values.get(name, 0) & ((1 << width) - 1)) << position
    return entry


def mpt_fields(entry):
    return {name: (entry >> position) & ((1 << width) - 1) for name, (position, width) in MPT_FIELDS.items()}


def mtt_entry(address, present=1):
    return (address << 12) | (present & 1)


@dataclass
class XlRequest:
    key: int
    pd: int
    access: int
    virt_addr: int
    length: int
    tag: int = 0
    func: int = 0

    def pack(self):
        return pack_fields(XL_REQ_FIELDS, self.__dict__)

    @property
    def mpt_index(self):
        return self.key >> 8


def unpack_xl_response(word):
    return unpack_fields(XL_RSP_FIELDS, word)


def check_mpt(request, entry):
    """Checks of the walk on one MPT entry: (failure, None) or (None, walk plan)."""
    m = mpt_fields(entry)
    span = max(request.length, 1)
    if not m["valid"] or m["key"] != request.key:
        return XL_INVALID_KEY, None
    if m["levels"] > 2:
        return XL_INVALID_KEY, None
    if m["pd"] != request.pd:
        return XL_PD_MISMATCH, None
    if request.access & ~m["access"]:
        return XL_ACCESS_DENIED, None
    if request.virt_addr < m["virt_base"]:
        return XL_OUT_OF_BOUNDS, None
    if request.virt_addr + span > m["virt_base"] + m["length"]:
        return XL_OUT_OF_BOUNDS, None
    offset = request.virt_addr - m["virt_base"]
    shift = m["page_shift"]
    if offset >> shift != (offset + span - 1) >> shift:
        return XL_OUT_OF_BOUNDS, None
    page = offset >> shift
    return None, {"levels": m["levels"], "offset": offset, "page": page,
                  "within": offset & ((1 << shift) - 1), "mtt_index": m["mtt_index"], "phys_base": m["phys_base"]}


def frame_address(leaf, within):
    return ((leaf >> 12 << 12) + within) & ADDRESS_MASK


def walk_exact(request, read_mpt, read_mtt):
    """One walk over fixed images. The readers return (cache status, entry)."""
    status, entry = read_mpt(request.mpt_index)
    if status != ST_OK:
        return FROM_MPT[status], 0
    failure, plan = check_mpt(request, entry)
    if failure is not None:
        return failure, 0
    if plan["levels"] == 0:
        return XL_OK, (plan["phys_base"] + plan["offset"]) & ADDRESS_MASK
    if plan["levels"] == 1:
        index = plan["mtt_index"] + plan["page"]
    else:
        index = plan["mtt_index"] + (plan["page"] >> 3)
    if index >= INDEX_LIMIT:
        return XL_NOT_PRESENT, 0
    status, entry = read_mtt(index)
    if status != ST_OK:
        return FROM_MTT[status], 0
    if not entry & 1:
        return XL_NOT_PRESENT, 0
    if plan["levels"] == 2:
        leaf_index = ((entry >> 12) & 0xFF_FFF8) | (plan["page"] & 7)
        status, entry = read_mtt(leaf_index)
        if status != ST_OK:
            return FROM_MTT[status], 0
        if not entry & 1:
            return XL_NOT_PRESENT, 0
    return XL_OK, frame_address(entry, plan["within"])


@dataclass
class EntryWrite:
    grant: int
    mask: int
    data: int
    pending: object

    @property
    def status(self):
        return self.pending.status


class XlateModel:
    """Expected outcomes of translations, allowing every grant time of each walk read.

    Client writes to MPT and MTT entries are kept with their grant cycle. A
    walk read granted in cycle t sees every write granted before t that ended
    ST_OK. A write whose response has not come yet may or may not apply, so
    both values are followed.
    """

    def __init__(self, subsystem, read_host):
        self.subsystem = subsystem
        self.read_host = read_host
        self.reset()

    def reset(self):
        self.writes = {}
        self.walked_mtt_lines = set()
        self.ambiguous = 0

    # client writes
    def client_write(self, cache, index, grant, mask, data, pending):
        self.writes.setdefault((cache, index), []).append(EntryWrite(grant, mask, data, pending))

    def unresolved_writes(self, before):
        return any(w.status is None and w.grant < before for history in self.writes.values() for w in history)

    # entry images
    def base(self, cache, index):
        cfg = CONFIGS[cache]
        model = self.subsystem[cache]
        line, offset = cfg.line_of(index), cfg.offset_of(index)
        state = model.lines.get(line)
        if state is not None:
            image = state.versions[0]
        else:
            image = bytes(self.read_host(model.line_address(line), cfg.line_bytes))
        start = offset * cfg.entry_bytes
        return int.from_bytes(image[start:start + cfg.entry_bytes], "little")

    def values(self, cache, index, time):
        """Every value entry index can have for a read granted in cycle time."""
        cfg = CONFIGS[cache]
        values = {self.base(cache, index)}
        for write in sorted(self.writes.get((cache, index), ()), key=lambda w: w.grant):
            if write.grant >= time:
                break
            if write.status is not None and write.status != ST_OK:
                continue
            written = set()
            for value in values:
                merged = bytearray(value.to_bytes(cfg.entry_bytes, "little"))
                fresh = write.data.to_bytes(cfg.entry_bytes, "little")
                for position in range(cfg.entry_bytes):
                    if (write.mask >> position) & 1:
                        merged[position] = fresh[position]
                written.add(int.from_bytes(merged, "little"))
            values = written if write.status == ST_OK else values | written
            if len(values) > VALUE_LIMIT:
                raise ValueError(f"{cache} entry {index:#x}: more than {VALUE_LIMIT} possible values")
        return values

    def read_outcomes(self, cache, index, low, high):
        """(cache status, entry, earliest grant) for a read granted in [low, high]."""
        cfg = CONFIGS[cache]
        model = self.subsystem[cache]
        if index >= model.table_size:
            return [(ST_RANGE_ERR, 0, low)]
        outcomes = []
        state = model.lines.get(cfg.line_of(index))
        poisoned_from = None if state is None or state.wb_error_cycle is None else state.wb_error_cycle
        if poisoned_from is not None and poisoned_from <= high:
            outcomes.append((ST_POISONED, 0, low))
        if state is not None and any(first <= high and last >= low for first, last in state.fill_failures):
            outcomes.append((ST_HOST_ERR, 0, low))

        # Once the failed write-back is older than the read, only ST_POISONED is possible
        if poisoned_from is not None and poisoned_from + 1 < low:
            return outcomes
        times = [low] + sorted({w.grant + 1 for w in self.writes.get((cache, index), ()) if low <= w.grant < high})
        earliest = {}
        for time in times:
            for value in self.values(cache, index, time):
                earliest.setdefault(value, time)
        outcomes += [(ST_OK, value, time) for value, time in earliest.items()]
        return outcomes

    # walks
    def outcomes(self, request, accepted, answered):
        """Every (status, physical address) the walk may return, and the MTT lines it may read."""
        results = set()
        mtt_lines = set()

        def leaf_step(index, low, plan):
            mtt_lines.add(index >> 3)
            for status, entry, _ in self.read_outcomes("mtt", index, low, answered):
                if status != ST_OK:
                    results.add((FROM_MTT[status], 0))
                elif not entry & 1:
                    results.add((XL_NOT_PRESENT, 0))
                else:
                    results.add((XL_OK, frame_address(entry, plan["within"])))

        for status, entry, time in self.read_outcomes("mpt", request.mpt_index, accepted, answered):
            if status != ST_OK:
                results.add((FROM_MPT[status], 0))
                continue
            failure, plan = check_mpt(request, entry)
            if failure is not None:
                results.add((failure, 0))
                continue
            if plan["levels"] == 0:
                results.add((XL_OK, (plan["phys_base"] + plan["offset"]) & ADDRESS_MASK))
                continue
            first = plan["mtt_index"] + (plan["page"] if plan["levels"] == 1 else plan["page"] >> 3)
            if first >= INDEX_LIMIT:
                results.add((XL_NOT_PRESENT, 0))
                continue
            if plan["levels"] == 1:
                leaf_step(first, time + 1, plan)
                continue
            mtt_lines.add(first >> 3)
            for status, directory, later in self.read_outcomes("mtt", first, time + 1, answered):
                if status != ST_OK:
                    results.add((FROM_MTT[status], 0))
                elif not directory & 1:
                    results.add((XL_NOT_PRESENT, 0))
                else:
                    leaf_step(((directory >> 12) & 0xFF_FFF8) | (plan["page"] & 7), later + 1, plan)
        return results, mtt_lines

    def check(self, request, accepted, answered, status, phys_addr):
        """None if the response is one the specification allows, else the reason."""
        results, lines = self.outcomes(request, accepted, answered)
        self.walked_mtt_lines |= lines
        self.last_outcomes = len(results)
        if len(results) > 1:
            self.ambiguous += 1
        if (status, phys_addr) in results:
            return None
        allowed = ", ".join(f"{XL_STATUS_NAMES.get(s, s)} {a:#x}" for s, a in sorted(results))
        return (f"status {XL_STATUS_NAMES.get(status, status)} address {phys_addr:#x}, "
                f"expected one of: {allowed}")

    def levels_seen(self, request, accepted, answered):
        """Level count of the MPT entry as of the acceptance, None unless it passes the checks."""
        for status, entry, _ in self.read_outcomes("mpt", request.mpt_index, accepted, accepted):
            if status == ST_OK and check_mpt(request, entry)[0] is None:
                return mpt_fields(entry)["levels"]
        return None

    def mtt_lines_of(self, request, accepted, now):
        return self.outcomes(request, accepted, now)[1]

"""Cover points of the top-level test plan."""

import os

import yaml
from cocotb_coverage.coverage import CoverCross, CoverItem, CoverPoint, coverage_db

from sb_types import (
    OP_FLUSH, OP_FORCE_UNLOCK, OP_INVALIDATE, OP_WRITEBACK,
    CACHE_NAMES, CONFIGS, OP_READ, OP_READ_LOCK, OP_WRITE, OP_WRITE_UNLOCK, ST_OK, ST_HOST_ERR, ST_RANGE_ERR, ST_POISONED,
    ST_UNSUPPORTED, ST_LOCK_ERR, AXI_OKAY, AXI_SLVERR, AXI_DECERR,
)

OPS = [OP_READ, OP_WRITE, "other"]
STATUSES = [ST_OK, ST_HOST_ERR, ST_RANGE_ERR, ST_LOCK_ERR, ST_POISONED, ST_UNSUPPORTED]
LATENCY_BINS = ["t+5", "queued", "host"]
DEPTH_BINS = ["1", "2-4", "5-8", "9+"]
CONTEXT_BINS = ["plain", "fill pending", "write-back in flight"]


def _op(op):
    return op if op in (OP_READ, OP_WRITE) else "other"


def _latency(latency):
    if latency == 5:
        return "t+5"
    if latency < 100:
        return "queued"
    return "host"


def _depth(depth):
    if depth <= 1:
        return "1"
    if depth <= 4:
        return "2-4"
    if depth <= 8:
        return "5-8"
    return "9+"


@CoverPoint("top.request.cache", xf=lambda cache, op, context: cache, bins=CACHE_NAMES)
@CoverPoint("top.request.op", xf=lambda cache, op, context: _op(op), bins=OPS)
@CoverPoint("top.request.context", xf=lambda cache, op, context: context, bins=CONTEXT_BINS)
@CoverCross("top.request.cache_x_op", items=["top.request.cache", "top.request.op"])
@CoverCross("top.request.op_x_context", items=["top.request.op", "top.request.context"],
            ign_bins=[("other", "fill pending"), ("other", "write-back in flight")])
def _sample_request(cache, op, context):
    pass


@CoverPoint("top.response.status", xf=lambda cache, op, status, latency: status, bins=STATUSES)
@CoverPoint("top.response.op", xf=lambda cache, op, status, latency: _op(op), bins=OPS)
@CoverPoint("top.response.latency", xf=lambda cache, op, status, latency: _latency(latency),
            bins=LATENCY_BINS)
@CoverPoint("top.response.cache", xf=lambda cache, op, status, latency: cache, bins=CACHE_NAMES)
@CoverCross("top.response.op_x_status", items=["top.response.op", "top.response.status"],
            ign_bins=[(OP_READ, ST_UNSUPPORTED), (OP_WRITE, ST_UNSUPPORTED), (OP_READ, ST_LOCK_ERR),
                      (OP_WRITE, ST_LOCK_ERR)])
@CoverCross("top.response.cache_x_latency", items=["top.response.cache", "top.response.latency"])
def _sample_response(cache, op, status, latency):
    pass


@CoverPoint("top.mtt.offset", xf=lambda op, offset: offset, bins=list(range(8)))
@CoverPoint("top.mtt.op", xf=lambda op, offset: _op(op), bins=[OP_READ, OP_WRITE])
@CoverCross("top.mtt.op_x_offset", items=["top.mtt.op", "top.mtt.offset"])
def _sample_mtt(op, offset):
    pass


@CoverPoint("top.fill.cache", xf=lambda cache, resp, depth, split: cache, bins=CACHE_NAMES)
@CoverPoint("top.fill.resp", xf=lambda cache, resp, depth, split: resp, bins=[AXI_OKAY, AXI_SLVERR, AXI_DECERR],
            bins_labels=["OKAY", "SLVERR", "DECERR"])
@CoverPoint("top.fill.depth", xf=lambda cache, resp, depth, split: _depth(depth), bins=DEPTH_BINS)
@CoverPoint("top.fill.split", xf=lambda cache, resp, depth, split: split, bins=[False, True])
@CoverCross("top.fill.resp_x_depth", items=["top.fill.resp", "top.fill.depth"])
def _sample_fill(cache, resp, depth, split):
    pass


@CoverPoint("top.writeback.cache", xf=lambda cache, resp, split: cache, bins=CACHE_NAMES)
@CoverPoint("top.writeback.resp", xf=lambda cache, resp, split: resp, bins=[AXI_OKAY, AXI_SLVERR, AXI_DECERR],
            bins_labels=["OKAY", "SLVERR", "DECERR"])
@CoverPoint("top.writeback.split", xf=lambda cache, resp, split: split, bins=[False, True])
def _sample_writeback(cache, resp, split):
    pass


@CoverPoint("top.host.interleaved_beats", xf=lambda seen: seen, bins=[True])
def _sample_interleave(seen):
    pass


@CoverPoint("top.reset.mid_traffic", xf=lambda busy: busy, bins=[True])
def _sample_reset(busy):
    pass


@CoverPoint("top.request.refused", xf=lambda cache: cache, bins=CACHE_NAMES)
def _sample_refused(cache):
    pass


LOCK_OUTCOMES = ["hit", "behind a fill", "behind a lock", "host error", "poisoned", "lock error", "range error"]
LOCK_ERRORS = ["second read-lock", "unlock by a non-owner", "unlock of an unlocked line", "unlock of another index"]
WAITER_BINS = ["0", "1", "2-5", "6-63", "64+"]


def _waiters(count):
    if count <= 1:
        return str(count)
    if count <= 5:
        return "2-5"
    return "6-63" if count < 64 else "64+"


@CoverPoint("top.lock.read_lock", xf=lambda outcome: outcome, bins=LOCK_OUTCOMES)
def _sample_read_lock(outcome):
    pass


@CoverPoint("top.lock.error", xf=lambda kind: kind, bins=LOCK_ERRORS)
def _sample_lock_error(kind):
    pass


@CoverPoint("top.lock.owner_request", xf=lambda op: _op(op), bins=[OP_READ, OP_WRITE])
def _sample_owner_request(op):
    pass


@CoverPoint("top.lock.unlock_waiters", xf=lambda count, new_owner: _waiters(count), bins=WAITER_BINS)
@CoverPoint("top.lock.unlock_new_owner", xf=lambda count, new_owner: new_owner, bins=[False, True])
def _sample_unlock(count, new_owner):
    pass


@CoverPoint("top.lock.reset_held", xf=lambda held: held, bins=[True])
def _sample_lock_reset(held):
    pass


def _lock_error_kind(model, txn):
    record = model.lock_record[txn.client]
    if txn.op == OP_READ_LOCK:
        return "second read-lock"
    line = model.cfg.line_of(txn.index)
    if record is not None and record != line:
        return "unlock of another index"
    state = model.lines.get(line)
    if state is not None and state.owner is not None:
        return "unlock by a non-owner"
    return "unlock of an unlocked line"


def _lock_grant(env, cache, pending):
    txn = pending.txn
    if cache != "qpc" or txn is None:
        return
    if txn.early == ST_LOCK_ERR:
        _sample_lock_error(_lock_error_kind(env.model[cache], txn))
    if txn.owner_request:
        _sample_owner_request(txn.op)
    if txn.op == OP_WRITE_UNLOCK and txn.early is None:
        released = txn.released or []
        _sample_unlock(len(released), any(waiter.op == OP_READ_LOCK for waiter in released))


def _lock_response(cache, pending):
    txn = pending.txn
    if cache != "qpc" or pending.op != OP_READ_LOCK or txn is None:
        return
    if txn.early == ST_LOCK_ERR:
        outcome = "lock error"
    elif txn.early == ST_RANGE_ERR:
        outcome = "range error"
    elif txn.early is not None:
        return
    elif pending.status == ST_HOST_ERR:
        outcome = "host error"
    elif pending.status == ST_POISONED:
        outcome = "poisoned"
    elif txn.release_position is not None:
        outcome = "behind a lock"
    elif pending.latency == 5:
        outcome = "hit"
    else:
        outcome = "behind a fill"
    _sample_read_lock(outcome)


def lock_reset_event(model):
    if any(state.owner is not None for state in model.lines.values()):
        _sample_lock_reset(True)


def grant_event(env, cache, pending):
    context = "plain"
    if pending.txn is not None and pending.txn.early is None:
        line = CONFIGS[cache].line_of(pending.index)
        if (cache, line) in env.axi.writes_by_line:
            context = "write-back in flight"
        elif (cache, line) in env.axi.reads_by_line:
            context = "fill pending"
    _sample_request(cache, pending.op, context)
    if cache == "mtt" and pending.op in (OP_READ, OP_WRITE):
        _sample_mtt(pending.op, pending.index & 7)
    if pending.presented is not None and pending.grant > pending.presented:
        _sample_refused(cache)
    _lock_grant(env, cache, pending)


def response_event(cache, pending):
    _sample_response(cache, pending.op, pending.status, pending.latency)
    _lock_response(cache, pending)


def fill_event(read, model):
    state = model.lines.get(read.line)
    depth = len(state.effect) + len(state.deferred) if state is not None else 0
    _sample_fill(read.cache, read.error, depth, len(read.pieces) > 1)


def writeback_event(write):
    _sample_writeback(write.cache, write.error, len(write.pieces) > 1)


def interleave_event():
    _sample_interleave(True)


def reset_event(busy):
    _sample_reset(busy)


def export(path):
    """Write the cover points hit so far, merged over every test of the run.

    The document is the one coverage_db.export_to_yaml() writes, item for
    item, but it goes through the C emitter of PyYAML where that is built,
    because the pure Python emitter took longer than some short tests.
    """
    data = {}
    for name in sorted(coverage_db, key=str.lower):
        item = coverage_db[name]
        entry = {"type": str(type(item)), "size": item.size, "coverage": item.coverage,
                 "cover_percentage": round(item.cover_percentage, 2)}
        if type(item) is not CoverItem:
            entry["weight"] = item.weight
            entry["at_least"] = item.at_least
            entry["bins:_hits"] = {str(key) if hasattr(key, "__iter__") else key: hits
                                   for key, hits in item.detailed_coverage.items()}
        data[name] = entry
    with open(path, "w") as handle:
        yaml.dump(data, handle, Dumper=getattr(yaml, "CDumper", yaml.Dumper), default_flow_style=False)


XL_STATUSES = list(range(8))
WALK_BINS = ["1", "2-8", "9-15", "16"]


def _walks(count):
    if count <= 1:
        return "1"
    if count <= 8:
        return "2-8"
    return "9-15" if count < 16 else "16"


@CoverPoint("top.xlate.client_outstanding", xf=lambda client, walks: client, bins=[1, 2, 3, 4])
@CoverPoint("top.xlate.walks", xf=lambda client, walks: _walks(walks), bins=WALK_BINS)
def _sample_xlate_accept(client, walks):
    pass


@CoverPoint("top.xlate.status", xf=lambda status, levels, outcomes: status, bins=XL_STATUSES,
            bins_labels=["OK", "INVALID_KEY", "PD_MISMATCH", "ACCESS_DENIED", "OUT_OF_BOUNDS", "NOT_PRESENT",
                         "HOST_ERR", "POISONED"])
@CoverPoint("top.xlate.levels", xf=lambda status, levels, outcomes: levels, bins=[0, 1, 2])
@CoverPoint("top.xlate.outcomes", xf=lambda status, levels, outcomes: "one" if outcomes == 1 else "several",
            bins=["one", "several"])
def _sample_xlate_response(status, levels, outcomes):
    pass


@CoverPoint("top.xlate.response_held", xf=lambda held: held, bins=[True])
def _sample_xlate_held(held):
    pass


@CoverPoint("top.prefetch.hint", xf=lambda count: count > 0, bins=[True])
def _sample_doorbell(count):
    pass


@CoverPoint("top.prefetch.read", xf=lambda cache: cache, bins=["qpc", "mtt"])
def _sample_prefetch_read(cache):
    pass


def xlate_accept_event(client_outstanding, walks):
    _sample_xlate_accept(client_outstanding, walks)


def xlate_response_event(pending):
    _sample_xlate_response(pending.status, pending.levels, pending.outcomes)


def xlate_held_event():
    _sample_xlate_held(True)


def doorbell_event(count):
    _sample_doorbell(count)


@CoverPoint("top.internal.merge", xf=lambda cache: cache, bins=["qpc", "mpt", "mtt"])
def _sample_internal_merge(cache):
    pass


def prefetch_read_event(cache):
    _sample_prefetch_read(cache)


def internal_merge_event(cache):
    _sample_internal_merge(cache)


# ECC, error records, interrupts and counters
ECC_WHERE = ["tag", "data"]
ECC_KINDS = ["single", "double"]
ECC_FINDERS = ["request", "scrubber"]
ECC_LINE_STATES = ["clean", "dirty"]


@CoverPoint("top.ecc.where", xf=lambda cache, where, kind, finder, state: where, bins=ECC_WHERE)
@CoverPoint("top.ecc.kind", xf=lambda cache, where, kind, finder, state: kind, bins=ECC_KINDS)
@CoverPoint("top.ecc.finder", xf=lambda cache, where, kind, finder, state: finder, bins=ECC_FINDERS)
@CoverPoint("top.ecc.line_state", xf=lambda cache, where, kind, finder, state: state, bins=ECC_LINE_STATES)
@CoverPoint("top.ecc.cache", xf=lambda cache, where, kind, finder, state: cache, bins=CACHE_NAMES)
@CoverCross("top.ecc.where_x_kind_x_state", items=["top.ecc.where", "top.ecc.kind", "top.ecc.line_state"])
@CoverCross("top.ecc.kind_x_finder", items=["top.ecc.kind", "top.ecc.finder"])
def _sample_ecc(cache, where, kind, finder, state):
    pass


@CoverPoint("top.ecc.case", xf=lambda case: case,
            bins=["chain on neighbour way", "masked merge", "several granules", "hit at t+5", "random mix",
                  "scrubber stopped", "scrubber interval", "scrubbed first and last granule",
                  "refetch read", "refetch masked write", "refetch request behind", "refetch many readers",
                  "refetch read-lock", "refetch walk read", "refetch during release", "refetch random mix",
                  "scrub and request race", "refetch full retry queue",
                  "poisoned read-lock", "tag error in a locked way", "tag error in a lock handoff chain",
                  "tag error beside a held B", "tag error found by the named index",
                  "scrub beside one-bank traffic", "free cycle wanted by the scrubber and the write queue",
                  "scrub beside a queued correction"])
def _sample_ecc_case(case):
    pass


@CoverPoint("top.error.record_kind", xf=lambda kind, overflow: kind, bins=[0, 1, 2, 3, 4, 5])
@CoverPoint("top.error.record_overflow", xf=lambda kind, overflow: overflow, bins=[0, 1])
def _sample_error_record(kind, overflow):
    pass


@CoverPoint("top.irq.class", xf=lambda bit, enabled, recorded: bit, bins=[0, 1, 2, 3])
@CoverPoint("top.irq.enabled", xf=lambda bit, enabled, recorded: enabled, bins=[False, True])
@CoverPoint("top.irq.recorded", xf=lambda bit, enabled, recorded: recorded, bins=[False, True])
@CoverCross("top.irq.class_x_enabled", items=["top.irq.class", "top.irq.enabled"])
@CoverCross("top.irq.class_x_recorded", items=["top.irq.class", "top.irq.recorded"])
def _sample_irq(bit, enabled, recorded):
    pass


@CoverPoint("top.irq.clear_race", xf=lambda offset: offset, bins=[-1, 0, 1],
            bins_labels=["error before clear", "same cycle", "error after clear"])
def _sample_clear_race(offset):
    pass


@CoverPoint("top.counter.checked", xf=lambda name, exact: name,
            bins=["hit", "miss", "merge", "eviction", "ecc_corrected", "ecc_uncorrected", "prefetch_drop"])
@CoverPoint("top.counter.exact", xf=lambda name, exact: exact, bins=[False, True])
def _sample_counter(name, exact):
    pass


@CoverPoint("top.counter.wrapped", xf=lambda name: name, bins=["hit", "miss"])
def _sample_counter_wrap(name):
    pass


def ecc_event(cache, where, kind, finder, state):
    _sample_ecc(cache, where, kind, finder, state)


def ecc_case_event(case):
    _sample_ecc_case(case)


def error_record_event(kind, overflow):
    _sample_error_record(kind, overflow)


def irq_event(bit, enabled, recorded):
    _sample_irq(bit, enabled, recorded)


def clear_race_event(offset):
    _sample_clear_race(offset)


def counter_event(name, exact):
    _sample_counter(name, exact)


def counter_wrap_event(name):
    _sample_counter_wrap(name)


# Short throughput cases of one cache
@CoverPoint("top.throughput.case", xf=lambda case: case, bins=["qpc miss burst", "qpc one data bank",
                                                                   "qpc one data bank write burst",
                                                                   "qpc one data bank slow writes"])
def _sample_throughput_case(case):
    pass


def throughput_case_event(case):
    _sample_throughput_case(case)


# Maintenance commands
MAINT_KINDS = ["invalidate", "invalidate range", "write back all", "flush all", "force unlock"]
MAINT_RESULTS = [ST_OK, ST_HOST_ERR, "not configured", "unknown"]
MAINT_CASES = ["pending fill, clean chain", "pending fill, dirty chain", "locked line", "poisoned slot",
               "write-back awaiting B", "queue full", "refused command", "reset while running",
               "first cycle after reset", "forced unlock with waiters", "forced unlock of an unlocked line",
               "under random traffic"]


def _maint_kind(op, first, last):
    if op == OP_INVALIDATE:
        return "invalidate" if first == last else "invalidate range"
    return {OP_WRITEBACK: "write back all", OP_FLUSH: "flush all", OP_FORCE_UNLOCK: "force unlock"}[op]


@CoverPoint("top.maint.cache", xf=lambda cache, kind, busy: cache, bins=CACHE_NAMES)
@CoverPoint("top.maint.kind", xf=lambda cache, kind, busy: kind, bins=MAINT_KINDS)
@CoverPoint("top.maint.busy_lines", xf=lambda cache, kind, busy: "none" if busy == 0 else "some",
            bins=["none", "some"])
@CoverCross("top.maint.cache_x_kind", items=["top.maint.cache", "top.maint.kind"],
            ign_bins=[(name, "force unlock") for name in CACHE_NAMES if name != "qpc"])
@CoverCross("top.maint.kind_x_busy", items=["top.maint.kind", "top.maint.busy_lines"])
def _sample_maint_issue(cache, kind, busy):
    pass


@CoverPoint("top.maint.result", xf=lambda kind, result: result, bins=MAINT_RESULTS)
@CoverPoint("top.maint.result_kind", xf=lambda kind, result: kind, bins=MAINT_KINDS)
@CoverCross("top.maint.kind_x_result", items=["top.maint.result_kind", "top.maint.result"],
            ign_bins=[("force unlock", ST_HOST_ERR)] + [(kind, "unknown") for kind in MAINT_KINDS])
def _sample_maint_done(kind, result):
    pass


@CoverPoint("top.maint.case", xf=lambda case: case, bins=MAINT_CASES)
def _sample_maint_case(case):
    pass


def maint_issue_event(cache, op, busy, first=0, last=0):
    _sample_maint_issue(cache, _maint_kind(op, first, last), busy)


def maint_done_event(cache, op, status, first=0, last=0):
    _sample_maint_done(_maint_kind(op, first, last), "unknown" if status is None else status)


def maint_case_event(case):
    _sample_maint_case(case)


# Way partitioning
PARTITION_CASES = ["fallback past a lock", "fallback past a poisoned line", "fallback past a write-back awaiting B",
                   "held way used", "mask widened with misses parked", "mask widened with a miss in the retry queue",
                   "mask narrowed with claimed misses", "mask narrowed with lines outside it",
                   "new mask two cycles after the write", "mask changed under random traffic"]


@CoverPoint("top.partition.mask_ways", xf=lambda cache, ways: ways, bins=[1, 2, 3, 4])
@CoverPoint("top.partition.mask_cache", xf=lambda cache, ways: cache, bins=CACHE_NAMES)
def _sample_way_mask(cache, ways):
    pass


@CoverPoint("top.partition.case", xf=lambda case: case, bins=PARTITION_CASES)
def _sample_partition_case(case):
    pass


def way_mask_event(masks):
    for cache, mask in masks.items():
        _sample_way_mask(cache, bin(mask & 0xF).count("1"))


def partition_case_event(case):
    _sample_partition_case(case)

"""Plain-Python checks of the reference model, the host memory and the host port rules."""

import os
import random
import sys
import unittest

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tb"))

from axi_monitor import AxiRules  # noqa: E402
from hostmem import HostMemoryCore, PatternMemory  # noqa: E402
from sb_model import (  # noqa: E402
    MPT_FIELDS, XL_ACCESS_DENIED, XL_INVALID_KEY, XL_NOT_PRESENT, XL_OK, XL_OUT_OF_BOUNDS, XL_PD_MISMATCH,
    CacheModel, ModelError, SubsystemModel, translate,
)
from xlate_model import (  # noqa: E402
    XL_HOST_ERR, XL_POISONED, XL_REQ_BITS, XlRequest, XlateModel, mpt_entry, mtt_entry, walk_exact,
)
from sb_types import (  # noqa: E402
    CONFIGS, OP_READ, OP_WRITE, OP_READ_LOCK, OP_WRITE_UNLOCK, OP_INVALIDATE, OP_WRITEBACK, OP_FLUSH,
    OP_FORCE_UNLOCK, Request, Response,
    ST_OK, ST_HOST_ERR, ST_POISONED, ST_RANGE_ERR, ST_UNSUPPORTED, ST_LOCK_ERR, AXI_SLVERR, AXI_OKAY,
    pack_array, pack_request, pack_response, unpack_array, unpack_request, unpack_response,
)

ALL_ONES = {name: (1 << cfg.entry_bytes) - 1 for name, cfg in CONFIGS.items()}


def make_model(name="cqc", size=1 << 12, base=0x1000_0000):
    core = HostMemoryCore(rng=random.Random(3))
    model = CacheModel(name, core.memory.read)
    model.configure(base, size)
    return core, model


class PackingTest(unittest.TestCase):
    def test_request_round_trip(self):
        for name, cfg in CONFIGS.items():
            rng = random.Random(cfg.ctx)
            request = Request(rng.randrange(16), rng.randrange(1 << 24), rng.randrange(256),
                              rng.getrandbits(cfg.entry_bytes), rng.getrandbits(cfg.entry_bits), rng.randrange(64))
            word = pack_request(cfg, request)
            self.assertLess(word.bit_length(), cfg.req_bits + 1)
            self.assertEqual(unpack_request(cfg, word), request)

    def test_field_positions_follow_the_interface_table(self):
        cfg = CONFIGS["cqc"]
        width = cfg.entry_bits
        word = pack_request(cfg, Request(0xF, 0, 0, 0, 0))
        self.assertEqual(word >> (width + width // 8 + 32), 0xF)
        word = pack_request(cfg, Request(0, 0, 0xA5, 0, 0))
        self.assertEqual((word >> (width + width // 8)) & 0xFF, 0xA5)
        word = pack_request(cfg, Request(0, 0, 0, 0, 0, func=0x2B))
        self.assertEqual(word >> (width + width // 8 + 36), 0x2B)
        self.assertEqual(cfg.req_bits, width + width // 8 + 42)
        rsp = pack_response(cfg, Response(0x5A, 4, 0))
        self.assertEqual(rsp >> (width + 4), 0x5A)
        self.assertEqual((rsp >> width) & 0xF, 4)

    def test_array_element_zero_is_lowest(self):
        cfg = CONFIGS["mtt"]
        words = [pack_response(cfg, Response(tag, 0, tag * 3)) for tag in range(6)]
        vector = pack_array(words, cfg.rsp_bits)
        self.assertEqual(vector & ((1 << cfg.rsp_bits) - 1), words[0])
        self.assertEqual([unpack_response(cfg, w).tag for w in unpack_array(vector, cfg.rsp_bits)],
                         list(range(6)))


class ModelOrderTest(unittest.TestCase):
    def test_interface_example_write_merges_into_pending_fill(self):
        core, model = make_model("qpc", size=64)
        host = core.memory.read(model.line_address(7), 256)
        data = int.from_bytes(bytes(range(256)), "little")
        model.grant(0, OP_READ, 7, 1, 0, 0, 10)
        model.grant(1, OP_WRITE, 7, 2, 0xF, data, 11)
        model.grant(2, OP_READ, 7, 3, 0, 0, 12)
        merged = bytes(range(4)) + host[4:]
        model.response(2, 3, ST_OK, int.from_bytes(merged, "little"), 400)
        model.response(1, 2, ST_OK, int.from_bytes(merged, "little"), 399)
        model.response(0, 1, ST_OK, int.from_bytes(host, "little"), 398)
        self.assertEqual(model.check_idle(), [])

    def test_read_sees_write_granted_before_it(self):
        core, model = make_model()
        model.grant(0, OP_WRITE, 5, 1, ALL_ONES["cqc"], 123, 10)
        model.grant(1, OP_READ, 5, 1, 0, 0, 11)
        with self.assertRaises(ModelError):
            old = int.from_bytes(core.memory.read(model.line_address(5), 64), "little")
            model.response(1, 1, ST_OK, old, 20)
            model.response(0, 1, ST_OK, 123, 21)

    def test_mtt_entries_share_a_line(self):
        core, model = make_model("mtt")
        model.grant(0, OP_WRITE, 8 * 3 + 2, 1, 0xFF, 0x1122334455667788, 10)
        model.grant(1, OP_READ, 8 * 3 + 2, 2, 0, 0, 11)
        model.grant(2, OP_READ, 8 * 3 + 3, 3, 0, 0, 12)
        neighbour = int.from_bytes(core.memory.read(model.line_address(3) + 24, 8), "little")
        model.response(2, 3, ST_OK, neighbour, 30)
        model.response(1, 2, ST_OK, 0x1122334455667788, 30)
        model.response(0, 1, ST_OK, 0x1122334455667788, 30)
        self.assertEqual(model.check_idle(), [])

    def test_byte_mask(self):
        core, model = make_model("mtt")
        host = int.from_bytes(core.memory.read(model.line_address(0), 8), "little")
        model.grant(0, OP_WRITE, 0, 1, 0b00000101, 0xAAAAAAAAAAAAAAAA, 10)
        expected = (host & ~0xFF00FF) | 0xAA00AA
        model.response(0, 1, ST_OK, expected, 20)
        self.assertEqual(model.check_idle(), [])

    def test_early_statuses(self):
        core, model = make_model("cqc", size=16)
        model.grant(0, OP_READ, 16, 1, 0, 0, 10)
        model.grant(0, 9, 3, 2, 0, 0, 10)
        model.grant(0, OP_READ_LOCK, 3, 3, 0, 0, 10)
        model.grant(0, 9, 99, 4, 0, 0, 10)
        model.response(0, 1, ST_RANGE_ERR, 0, 15)
        model.response(0, 2, ST_UNSUPPORTED, 0, 15)
        model.response(0, 3, ST_UNSUPPORTED, 0, 15)
        model.response(0, 4, ST_UNSUPPORTED, 0, 15)
        with self.assertRaises(ModelError):
            model.grant(0, OP_READ, 17, 5, 0, 0, 11)
            model.response(0, 5, ST_OK, 0, 16)

    def test_response_before_five_cycles_fails(self):
        core, model = make_model()
        model.grant(0, OP_READ, 1, 1, 0, 0, 10)
        with self.assertRaises(ModelError):
            model.response(0, 1, ST_OK, 0, 14)

    def test_duplicate_and_unknown_responses_fail(self):
        core, model = make_model()
        model.grant(0, OP_READ, 1, 1, 0, 0, 10)
        with self.assertRaises(ModelError):
            model.grant(0, OP_READ, 2, 1, 0, 0, 11)
        with self.assertRaises(ModelError):
            model.response(3, 1, ST_OK, 0, 20)

    def test_unanswered_request_is_reported(self):
        core, model = make_model()
        model.grant(0, OP_READ, 1, 1, 0, 0, 10)
        self.assertEqual(len(model.check_idle()), 2)


class ModelErrorTest(unittest.TestCase):
    def test_failed_fill_drops_chained_write(self):
        core, model = make_model()
        host = int.from_bytes(core.memory.read(model.line_address(4), 64), "little")
        model.grant(0, OP_READ, 4, 1, 0, 0, 10)
        model.grant(1, OP_WRITE, 4, 2, ALL_ONES["cqc"], 77, 12)
        model.fill_done(4, 14, 300, error=True)
        model.response(0, 1, ST_HOST_ERR, 0, 305)
        model.response(1, 2, ST_HOST_ERR, 0, 306)
        model.grant(2, OP_READ, 4, 3, 0, 0, 400)
        model.response(2, 3, ST_OK, host, 800)
        self.assertEqual(model.check_idle(), [])

    def test_host_error_needs_a_failed_fill(self):
        core, model = make_model()
        model.grant(0, OP_READ, 4, 1, 0, 0, 10)
        with self.assertRaises(ModelError):
            model.response(0, 1, ST_HOST_ERR, 0, 305)

    def test_strict_chains_catch_an_escaped_waiter(self):
        core, model = make_model()
        model.strict_chains = True
        host = int.from_bytes(core.memory.read(model.line_address(4), 64), "little")
        model.grant(0, OP_READ, 4, 1, 0, 0, 10)
        model.grant(1, OP_READ, 4, 2, 0, 0, 50)
        model.fill_done(4, 14, 300, error=True)
        model.response(0, 1, ST_HOST_ERR, 0, 305)
        with self.assertRaises(ModelError):
            model.response(1, 2, ST_OK, host, 306)

    def test_late_request_cannot_join_a_failed_chain(self):
        core, model = make_model()
        model.grant(0, OP_READ, 4, 1, 0, 0, 10)
        model.grant(1, OP_READ, 4, 2, 0, 0, 290)
        model.grant(2, OP_READ, 4, 3, 0, 0, 321)
        model.fill_done(4, 14, 300, error=True)
        model.response(0, 1, ST_HOST_ERR, 0, 305)
        model.response(1, 2, ST_HOST_ERR, 0, 318)
        with self.assertRaises(ModelError):
            model.response(2, 3, ST_HOST_ERR, 0, 330)

    def test_request_granted_while_the_walk_runs_may_join(self):
        core, model = make_model()
        model.grant(0, OP_READ, 4, 1, 0, 0, 10)
        model.grant(1, OP_WRITE, 4, 2, ALL_ONES["cqc"], 9, 298)
        model.grant(2, OP_READ, 4, 3, 0, 0, 306)
        model.fill_done(4, 14, 300, error=True)
        model.response(0, 1, ST_HOST_ERR, 0, 304)
        model.response(1, 2, ST_HOST_ERR, 0, 305)
        model.response(2, 3, ST_HOST_ERR, 0, 311)
        self.assertEqual(model.check_idle(), [])

    def test_host_error_head_needs_its_own_failed_read(self):
        core, model = make_model()
        model.grant(0, OP_READ, 4, 1, 0, 0, 10)
        model.fill_done(4, 14, 300, error=True)
        model.response(0, 1, ST_HOST_ERR, 0, 305)
        model.grant(1, OP_READ, 4, 2, 0, 0, 400)
        with self.assertRaises(ModelError):
            model.response(1, 2, ST_HOST_ERR, 0, 800)

    def test_request_granted_after_a_failed_b_is_poisoned_at_once(self):
        core, model = make_model()
        model.grant(0, OP_WRITE, 4, 1, ALL_ONES["cqc"], 5, 10)
        model.response(0, 1, ST_OK, 5, 300)
        model.writeback_done(4, (5).to_bytes(64, "little"), 900, error=True)
        txn = model.grant(1, OP_READ, 4, 2, 0, 0, 901)
        self.assertTrue(txn.fixed_latency)
        with self.assertRaises(ModelError):
            model.response(1, 2, ST_OK, 5, 906)

    def test_poisoned_never_before_the_failed_b(self):
        core, model = make_model()
        model.grant(0, OP_WRITE, 4, 1, ALL_ONES["cqc"], 5, 10)
        model.response(0, 1, ST_OK, 5, 300)
        model.grant(1, OP_READ, 4, 2, 0, 0, 880)
        with self.assertRaises(ModelError):
            model.response(1, 2, ST_POISONED, 0, 885)

    def test_failed_writeback_poisons_later_requests(self):
        core, model = make_model()
        model.grant(0, OP_WRITE, 4, 1, ALL_ONES["cqc"], 5, 10)
        model.response(0, 1, ST_OK, 5, 300)
        line = (5).to_bytes(64, "little")
        model.writeback_done(4, line, 900, error=True)
        txn = model.grant(1, OP_READ, 4, 2, 0, 0, 905)
        self.assertTrue(txn.fixed_latency)
        with self.assertRaises(ModelError):
            model.response(1, 2, ST_OK, 5, 910)

    def test_poisoned_is_monotonic_in_grant_order(self):
        core, model = make_model()
        model.grant(0, OP_WRITE, 4, 1, ALL_ONES["cqc"], 5, 10)
        model.response(0, 1, ST_OK, 5, 300)
        model.grant(1, OP_WRITE, 4, 2, ALL_ONES["cqc"], 6, 800)
        model.grant(2, OP_READ, 4, 3, 0, 0, 801)
        model.writeback_done(4, (5).to_bytes(64, "little"), 850, error=True)
        model.response(1, 2, ST_POISONED, 0, 851)
        with self.assertRaises(ModelError):
            model.response(2, 3, ST_OK, 5, 852)

    def test_writeback_must_carry_a_written_version(self):
        core, model = make_model()
        model.grant(0, OP_WRITE, 4, 1, 0x1, 5, 10)
        host = core.memory.read(model.line_address(4), 64)
        written = bytes([5]) + host[1:]
        model.response(0, 1, ST_OK, int.from_bytes(written, "little"), 300)
        model.writeback_done(4, written, 900, error=False)
        self.assertEqual(model.check_idle(), [])
        model.writeback_done(4, written, 1900, error=False)
        self.assertEqual(len(model.check_idle()), 1)

    def test_clean_writeback_is_reported(self):
        core, model = make_model()
        host = core.memory.read(model.line_address(4), 64)
        model.grant(0, OP_READ, 4, 1, 0, 0, 10)
        model.response(0, 1, ST_OK, int.from_bytes(host, "little"), 300)
        model.writeback_done(4, host, 900, error=False)
        self.assertEqual(len(model.check_idle()), 1)

    def test_zero_mask_write_still_dirties(self):
        core, model = make_model()
        host = core.memory.read(model.line_address(4), 64)
        model.grant(0, OP_WRITE, 4, 1, 0, 99, 10)
        model.response(0, 1, ST_OK, int.from_bytes(host, "little"), 300)
        model.writeback_done(4, host, 900, error=False)
        self.assertEqual(model.check_idle(), [])

    def test_reset_forgets_dirty_data(self):
        core, model = make_model()
        host = core.memory.read(model.line_address(4), 64)
        model.grant(0, OP_WRITE, 4, 1, ALL_ONES["cqc"], 5, 10)
        model.response(0, 1, ST_OK, 5, 300)
        model.grant(1, OP_READ, 4, 2, 0, 0, 310)
        self.assertEqual(model.abandon(), [])
        model.configure(model.table_base, 1 << 12)
        model.grant(1, OP_READ, 4, 2, 0, 0, 400)
        model.response(1, 2, ST_OK, int.from_bytes(host, "little"), 800)
        self.assertEqual(model.check_idle(), [])


class ModelLockTest(unittest.TestCase):
    def test_interface_lock_example(self):
        core, model = make_model("qpc", size=64)
        host = core.memory.read(model.line_address(5), 256)
        full = ALL_ONES["qpc"]
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.grant(1, OP_WRITE, 5, 2, 0x0F, 0xAAAAAAAA, 12)
        model.grant(0, OP_WRITE, 5, 3, full, 1, 14)
        model.response(0, 1, ST_OK, int.from_bytes(host, "little"), 15)
        model.response(0, 3, ST_OK, 1, 19)
        model.grant(0, OP_WRITE_UNLOCK, 5, 4, full, 3, 20, port="unlock")
        model.response(0, 4, ST_OK, 3, 25)
        expected = (3 & ~0xFFFFFFFF) | 0xAAAAAAAA
        model.response(1, 2, ST_OK, expected, 28)
        self.assertEqual(model.check_idle(), [])

    def test_owner_keeps_a_line_whose_writeback_failed(self):
        core, model = make_model("qpc", size=64)
        full = ALL_ONES["qpc"]
        model.grant(0, OP_WRITE, 5, 1, full, 1, 10)
        model.response(0, 1, ST_OK, 1, 300)
        model.grant(0, OP_READ_LOCK, 5, 2, 0, 0, 310)
        model.response(0, 2, ST_OK, 1, 315)
        model.writeback_done(5, (1).to_bytes(256, "little"), 900, error=True)
        model.grant(0, OP_WRITE, 5, 3, full, 2, 910)
        model.response(0, 3, ST_OK, 2, 915)
        model.grant(0, OP_WRITE_UNLOCK, 5, 4, full, 3, 920, port="unlock")
        model.response(0, 4, ST_OK, 3, 925)
        model.grant(1, OP_READ, 5, 5, 0, 0, 930)
        with self.assertRaises(ModelError):
            model.response(1, 5, ST_OK, 3, 935)

    def lock_waiter_and_failed_writeback(self, b_cycle):
        core, model = make_model("qpc", size=64)
        full = ALL_ONES["qpc"]
        model.grant(0, OP_WRITE, 5, 1, full, 1, 10)
        model.response(0, 1, ST_OK, 1, 300)
        model.grant(0, OP_READ_LOCK, 5, 2, 0, 0, 310)
        model.response(0, 2, ST_OK, 1, 315)
        model.grant(1, OP_READ, 5, 3, 0, 0, 320)
        if b_cycle < 920:
            model.writeback_done(5, (1).to_bytes(256, "little"), b_cycle, error=True)
        model.grant(0, OP_WRITE_UNLOCK, 5, 4, full, 3, 920, port="unlock")
        model.response(0, 4, ST_OK, 3, 925)
        if b_cycle >= 920:
            model.writeback_done(5, (1).to_bytes(256, "little"), b_cycle, error=True)
        return model

    def test_lock_waiter_of_a_failed_writeback_is_poisoned(self):
        model = self.lock_waiter_and_failed_writeback(900)
        with self.assertRaises(ModelError):
            model.response(1, 3, ST_OK, 3, 927)
        model = self.lock_waiter_and_failed_writeback(900)
        model.response(1, 3, ST_POISONED, 0, 927)

    def test_lock_waiter_released_before_the_failed_b_may_read(self):
        model = self.lock_waiter_and_failed_writeback(921)
        model.response(1, 3, ST_OK, 3, 927)

    def test_lock_rules(self):
        core, model = make_model("qpc", size=64)
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.response(0, 1, ST_OK, int.from_bytes(core.memory.read(model.line_address(5), 256), "little"), 15)
        self.assertEqual(model.grant(0, OP_READ_LOCK, 6, 2, 0, 0, 16).early, ST_LOCK_ERR)
        self.assertEqual(model.grant(1, OP_WRITE_UNLOCK, 5, 3, 0, 0, 17, port="unlock").early, ST_LOCK_ERR)
        self.assertEqual(model.grant(0, OP_WRITE_UNLOCK, 6, 4, 0, 0, 17, port="unlock").early, ST_LOCK_ERR)
        self.assertEqual(model.grant(0, OP_WRITE_UNLOCK, 5, 5, 0, 0, 17).early, ST_UNSUPPORTED)
        self.assertEqual(model.grant(0, OP_READ, 5, 6, 0, 0, 17, port="unlock").early, ST_UNSUPPORTED)

    def host(self, core, model, line):
        return int.from_bytes(core.memory.read(model.line_address(line), 256), "little")

    def test_interface_example_release_bound(self):
        core, model = make_model("qpc", size=64)
        full = ALL_ONES["qpc"]
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.response(0, 1, ST_OK, self.host(core, model, 5), 15)
        waiter = model.grant(1, OP_WRITE, 5, 2, 0x0F, 0xAAAAAAAA, 16)
        unlock = model.grant(0, OP_WRITE_UNLOCK, 5, 4, full, 3, 20, port="unlock")
        self.assertTrue(unlock.fixed_latency)
        self.assertFalse(waiter.fixed_latency)
        self.assertEqual(unlock.released, [waiter])
        model.response(0, 4, ST_OK, 3, 25)
        model.response(1, 2, ST_OK, (3 & ~0xFFFFFFFF) | 0xAAAAAAAA, 28)
        self.assertEqual(model.release_slack(unlock), [0])
        self.assertEqual(model.check_idle(), [])

    def test_release_bound_counts_other_responses_on_the_port(self):
        core, model = make_model("qpc", size=64)
        full = ALL_ONES["qpc"]
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.response(0, 1, ST_OK, self.host(core, model, 5), 15)
        model.grant(2, OP_READ, 9, 9, 0, 0, 17)
        waiters = [model.grant(2, OP_READ, 5, 2, 0, 0, 18), model.grant(3, OP_READ, 5, 3, 0, 0, 19)]
        unlock = model.grant(0, OP_WRITE_UNLOCK, 5, 4, full, 7, 20, port="unlock")
        model.response(0, 4, ST_OK, 7, 25)
        model.response(2, 9, ST_OK, self.host(core, model, 9), 26)
        model.response(2, 2, ST_OK, 7, 29)
        model.response(3, 3, ST_OK, 7, 31)
        self.assertEqual([w.release_position for w in waiters], [1, 2])
        self.assertEqual(model.release_slack(unlock), [29 - (24 + 1 + 3 + 1), 31 - (24 + 2 + 3)])

    def test_owner_requests_are_fixed_latency_once_the_lock_is_answered(self):
        core, model = make_model("qpc", size=64)
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        early = model.grant(0, OP_WRITE, 5, 2, 0xF, 1, 11)
        self.assertFalse(early.fixed_latency)
        model.response(0, 1, ST_OK, self.host(core, model, 5), 400)
        later = model.grant(0, OP_READ, 5, 3, 0, 0, 401)
        self.assertTrue(later.fixed_latency and later.owner_request)
        other = model.grant(1, OP_READ, 5, 4, 0, 0, 402)
        self.assertFalse(other.fixed_latency)

    def test_failing_case_write_between_lock_and_unlock(self):
        core, model = make_model("qpc", size=64)
        full = ALL_ONES["qpc"]
        model.grant(0, OP_READ_LOCK, 7, 1, 0, 0, 10)
        model.grant(0, OP_WRITE, 7, 2, full, 1, 11)
        model.response(0, 1, ST_OK, self.host(core, model, 7), 400)
        model.response(0, 2, ST_OK, 1, 401)
        model.grant(0, OP_WRITE_UNLOCK, 7, 3, full, 2, 405, port="unlock")
        model.response(0, 3, ST_OK, 2, 410)
        self.assertEqual(model.expected_host(7), (2).to_bytes(256, "little"))
        self.assertEqual(model.check_idle(), [])

    def test_unlock_before_the_lock_answer_is_refused(self):
        core, model = make_model("qpc", size=64)
        full = ALL_ONES["qpc"]
        model.grant(0, OP_READ_LOCK, 7, 1, 0, 0, 10)
        early = model.grant(0, OP_WRITE_UNLOCK, 7, 2, full, 5, 15, port="unlock")
        self.assertEqual(early.early, ST_LOCK_ERR)
        model.response(0, 1, ST_OK, self.host(core, model, 7), 15)
        model.response(0, 2, ST_LOCK_ERR, 0, 20)
        unlock = model.grant(0, OP_WRITE_UNLOCK, 7, 3, full, 6, 16, port="unlock")
        self.assertIsNone(unlock.early)
        model.response(0, 3, ST_OK, 6, 21)
        self.assertEqual(model.check_idle(), [])

    def test_unlock_while_the_lock_waits_for_its_fill_is_refused(self):
        core, model = make_model("qpc", size=64)
        model.grant(0, OP_READ_LOCK, 7, 1, 0, 0, 10)
        model.fill_started(7, 14)
        early = model.grant(0, OP_WRITE_UNLOCK, 7, 2, 0, 0, 30, port="unlock")
        self.assertEqual(early.early, ST_LOCK_ERR)
        model.fill_done(7, 14, 300, False)
        with self.assertRaises(ModelError):
            model.grant(0, OP_WRITE_UNLOCK, 7, 3, 0, 0, 302, port="unlock")

    def test_read_lock_in_the_queue_takes_the_lock_and_others_stay(self):
        core, model = make_model("qpc", size=64)
        full = ALL_ONES["qpc"]
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.response(0, 1, ST_OK, self.host(core, model, 5), 15)
        lock_b = model.grant(1, OP_READ_LOCK, 5, 1, 0, 0, 16)
        read_c = model.grant(2, OP_READ, 5, 1, 0, 0, 17)
        write_b = model.grant(1, OP_WRITE, 5, 2, full, 0xB, 18)
        unlock_a = model.grant(0, OP_WRITE_UNLOCK, 5, 2, full, 0xA, 20, port="unlock")
        self.assertEqual(unlock_a.released, [lock_b, write_b])
        self.assertEqual([lock_b.release_position, write_b.release_position], [1, 3])
        self.assertEqual(model.lines[5].deferred, [read_c])
        self.assertEqual(model.lines[5].owner, 1)
        model.response(0, 2, ST_OK, 0xA, 25)
        model.response(1, 2, ST_OK, 0xB, 29)
        model.response(1, 1, ST_OK, 0xA, 30)
        self.assertEqual(model.release_slack(unlock_a), [29 - (24 + 3 + 3)])

        # C's read is still behind B's lock
        with self.assertRaises(ModelError):
            model.response(2, 1, ST_OK, 0xB, 31)

    def test_queued_read_answered_after_the_new_owner_unlocks(self):
        core, model = make_model("qpc", size=64)
        full = ALL_ONES["qpc"]
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.response(0, 1, ST_OK, self.host(core, model, 5), 15)
        model.grant(1, OP_READ_LOCK, 5, 1, 0, 0, 16)
        model.grant(2, OP_READ, 5, 1, 0, 0, 17)
        model.grant(0, OP_WRITE_UNLOCK, 5, 2, full, 0xA, 20, port="unlock")
        model.response(0, 2, ST_OK, 0xA, 25)
        model.response(1, 1, ST_OK, 0xA, 29)
        model.grant(1, OP_WRITE_UNLOCK, 5, 2, 0x1, 0xC, 40, port="unlock")
        model.response(1, 2, ST_OK, 0xC, 45)
        model.response(2, 1, ST_OK, 0xC, 48)
        self.assertEqual(model.check_idle(), [])
        self.assertIsNone(model.lock_record[1])

    def test_two_holders_are_caught(self):
        core, model = make_model("qpc", size=64)
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.response(0, 1, ST_OK, self.host(core, model, 5), 15)
        model.grant(1, OP_READ_LOCK, 5, 1, 0, 0, 16)
        with self.assertRaises(ModelError):
            model.response(1, 1, ST_OK, self.host(core, model, 5), 30)

    def test_failed_fill_under_two_read_locks(self):
        core, model = make_model("qpc", size=64)
        model.strict_chains = True
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.grant(1, OP_READ_LOCK, 5, 1, 0, 0, 12)
        model.grant(2, OP_READ, 5, 1, 0, 0, 13)
        model.fill_done(5, 14, 300, error=True)

        # Responses of different clients leave in any order
        model.response(2, 1, ST_HOST_ERR, 0, 305)
        model.response(1, 1, ST_HOST_ERR, 0, 304)
        model.response(0, 1, ST_HOST_ERR, 0, 303)
        self.assertEqual(model.lock_record, [None] * 6)
        self.assertIsNone(model.lines[5].owner)
        model.grant(1, OP_READ_LOCK, 5, 2, 0, 0, 400)
        model.response(1, 2, ST_OK, self.host(core, model, 5), 800)
        self.assertEqual(model.lines[5].holder, 1)

    def test_failed_read_lock_frees_the_line_at_its_answer(self):
        # The chain's head waits for its client's port, but the line is free once the read-lock has failed
        core, model = make_model("qpc", size=64)
        model.grant(2, OP_READ, 5, 1, 0, 0, 10)
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 12)
        model.fill_done(5, 14, 300, error=True)
        model.response(0, 1, ST_HOST_ERR, 0, 304)
        later = model.grant(1, OP_READ_LOCK, 5, 1, 0, 0, 320)
        model.fill_done(5, 321, 600, error=False)
        model.response(1, 1, ST_OK, self.host(core, model, 5), 610)
        self.assertEqual(model.lines[5].holder, 1)
        model.response(2, 1, ST_HOST_ERR, 0, 700)
        self.assertIsNone(later.early)

    def test_read_lock_of_a_poisoned_line(self):
        core, model = make_model("qpc", size=64)
        full = ALL_ONES["qpc"]
        model.grant(0, OP_WRITE, 5, 1, full, 5, 10)
        model.response(0, 1, ST_OK, 5, 300)
        model.writeback_done(5, (5).to_bytes(256, "little"), 900, error=True)
        lock = model.grant(1, OP_READ_LOCK, 5, 2, 0, 0, 905)
        read = model.grant(2, OP_READ, 5, 3, 0, 0, 906)
        self.assertTrue(lock.fixed_latency and read.fixed_latency)
        model.response(1, 2, ST_POISONED, 0, 910)
        model.response(2, 3, ST_POISONED, 0, 911)
        self.assertIsNone(model.lock_record[1])
        self.assertEqual(model.grant(1, OP_READ_LOCK, 6, 4, 0, 0, 920).early, None)

    def test_unlock_answered_with_an_error_is_caught(self):
        core, model = make_model("qpc", size=64)
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.response(0, 1, ST_OK, self.host(core, model, 5), 15)
        model.grant(0, OP_WRITE_UNLOCK, 5, 2, 0, 0, 20, port="unlock")
        with self.assertRaises(ModelError):
            model.response(0, 2, ST_LOCK_ERR, 0, 25)

    def test_release_order_per_client(self):
        core, model = make_model("qpc", size=64)
        host = self.host(core, model, 5)
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.response(0, 1, ST_OK, host, 15)
        model.grant(1, OP_READ, 5, 1, 0, 0, 16)
        model.grant(1, OP_READ, 5, 2, 0, 0, 17)
        model.grant(0, OP_WRITE_UNLOCK, 5, 2, 0, 0, 20, port="unlock")
        model.response(0, 2, ST_OK, host, 25)
        model.response(1, 2, ST_OK, host, 28)
        model.response(1, 1, ST_OK, host, 29)
        self.assertEqual(len(model.check_idle()), 1)

    def test_lock_held_at_the_end_is_reported(self):
        core, model = make_model("qpc", size=64)
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.response(0, 1, ST_OK, self.host(core, model, 5), 15)
        self.assertEqual(len(model.check_idle()), 1)

    def test_reset_clears_locks(self):
        core, model = make_model("qpc", size=64)
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.response(0, 1, ST_OK, self.host(core, model, 5), 15)
        model.grant(1, OP_WRITE, 5, 1, 0xF, 1, 16)
        self.assertEqual(model.abandon(), [])
        model.configure(model.table_base, 64)
        self.assertEqual(model.lock_record, [None] * 6)
        model.grant(1, OP_READ_LOCK, 5, 2, 0, 0, 100)
        model.response(1, 2, ST_OK, self.host(core, model, 5), 105)
        self.assertEqual(model.grant(0, OP_WRITE_UNLOCK, 5, 3, 0, 0, 110, port="unlock").early, ST_LOCK_ERR)

    def test_lock_errors_and_their_order(self):
        core, model = make_model("qpc", size=64)
        self.assertEqual(model.grant(0, OP_READ_LOCK, 64, 1, 0, 0, 10).early, ST_RANGE_ERR)
        self.assertIsNone(model.lock_record[0])
        self.assertEqual(model.grant(1, OP_WRITE_UNLOCK, 99, 2, 0, 0, 10, port="unlock").early, ST_RANGE_ERR)
        self.assertEqual(model.grant(1, OP_WRITE_UNLOCK, 3, 3, 0, 0, 10, port="unlock").early, ST_LOCK_ERR)
        self.assertEqual(model.grant(2, OP_READ_LOCK, 3, 4, 0, 0, 10, port="unlock").early, ST_UNSUPPORTED)

    def test_lock_unsupported_outside_qpc(self):
        core, model = make_model("mpt", size=64)
        self.assertEqual(model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10).early, ST_UNSUPPORTED)


class TranslationTest(unittest.TestCase):
    def mpt(self, **values):
        entry = 0
        for name, (position, width) in MPT_FIELDS.items():
            entry |= (values.get(name, 0) & ((1 << width) - 1)) << position
        return entry

    def test_interface_example(self):
        key = (5 << 8) | 0x42
        mpt = self.mpt(valid=1, key=key, pd=9, access=0b1111, levels=2, page_shift=12,
                       virt_base=0x7000_0000, length=0x10_0000, mtt_index=64)
        mtt = {66: (800 << 12) | 1, 802: (0x12345 << 12) | 1}
        status, address = translate(lambda index: mpt if index == 5 else None, mtt.get,
                                    key, 9, 0b0001, 0x7001_2340, 256)
        self.assertEqual((status, address), (XL_OK, 0x1234_5340))

    def test_checks_in_order(self):
        key = (5 << 8) | 1
        mpt = self.mpt(valid=1, key=key, pd=9, access=0b0001, levels=0, page_shift=12,
                       virt_base=0x1000, length=0x2000, phys_base=0x9_0000)
        walk = lambda **r: translate(lambda index: mpt, lambda index: None, r.get("key", key), r.get("pd", 9),
                                     r.get("access", 1), r.get("va", 0x1100), r.get("length", 16))
        self.assertEqual(walk(), (XL_OK, 0x9_0100))
        self.assertEqual(walk(key=key + 1)[0], XL_INVALID_KEY)
        self.assertEqual(walk(pd=8)[0], XL_PD_MISMATCH)
        self.assertEqual(walk(access=2)[0], XL_ACCESS_DENIED)
        self.assertEqual(walk(va=0xFFF)[0], XL_OUT_OF_BOUNDS)
        self.assertEqual(walk(va=0x2FF8, length=16)[0], XL_OUT_OF_BOUNDS)
        self.assertEqual(walk(va=0x1FF8, length=16)[0], XL_OUT_OF_BOUNDS)

    def test_not_present_leaf(self):
        key = 7 << 8
        mpt = self.mpt(valid=1, key=key, levels=1, page_shift=12, virt_base=0, length=1 << 20, mtt_index=3)
        status, _ = translate(lambda index: mpt, {4: 0x5000}.get, key, 0, 0, 0x1000, 1)
        self.assertEqual(status, XL_NOT_PRESENT)


class HostMemoryTest(unittest.TestCase):
    def test_pattern_is_stable_and_distinct(self):
        first = PatternMemory(seed=5)
        second = PatternMemory(seed=5)
        self.assertEqual(first.read(0x1234_5000, 64), second.read(0x1234_5000, 64))
        self.assertNotEqual(first.read(0x1234_5000, 64), first.read(0x1234_5040, 64))

    def test_read_latency_bounds_and_out_of_order(self):
        core = HostMemoryCore(rng=random.Random(9))
        for number in range(40):
            core.accept_ar(0, number, 0x1000 + number * 64, 0)
        returned = []
        for cycle in range(700):
            beat = core.next_r(cycle)
            if beat is not None:
                returned.append((cycle, beat[0]))
        self.assertEqual(len(returned), 40)
        self.assertTrue(all(100 <= cycle <= 640 for cycle, _ in returned))
        self.assertNotEqual([axi_id for _, axi_id in returned], sorted(axi_id for _, axi_id in returned))

    def test_fixed_latency(self):
        core = HostMemoryCore(rng=random.Random(9), interleave=False)
        core.set_fixed_latency(333)
        core.accept_ar(10, 1, 0x1000, 3)
        cycles = [cycle for cycle in range(800) if core.next_r(cycle) is not None]
        self.assertEqual(cycles, [343, 344, 345, 346])

    def test_beats_interleave_across_ids_and_stay_in_order_within_one(self):
        core = HostMemoryCore(rng=random.Random(2))
        core.set_fixed_latency(100)
        core.memory.write(0x2000, bytes(range(256)))
        core.accept_ar(0, 1, 0x2000, 3)
        core.accept_ar(0, 2, 0x3000, 3)
        core.accept_ar(0, 1, 0x4000, 0)
        beats = []
        for cycle in range(200):
            beat = core.next_r(cycle)
            if beat is not None:
                beats.append(beat)
        ids = [beat[0] for beat in beats]
        switches = sum(1 for a, b in zip(ids, ids[1:]) if a != b)
        self.assertGreater(switches, 1)
        first = [beat for beat in beats if beat[0] == 1]
        self.assertEqual(b"".join(beat[1] for beat in first[:4]), bytes(range(256)))
        self.assertEqual([beat[3] for beat in first], [False, False, False, True, True])

    def test_error_injection(self):
        core = HostMemoryCore(rng=random.Random(2))
        core.inject("read", AXI_SLVERR, match=lambda burst: burst.address == 0x40)
        core.set_fixed_latency(100)
        core.accept_ar(0, 1, 0x0, 0)
        core.accept_ar(0, 2, 0x40, 0)
        core.accept_ar(0, 3, 0x40, 0)
        resps = {}
        for cycle in range(200):
            beat = core.next_r(cycle)
            if beat is not None:
                resps.setdefault(beat[0], beat[2])
        self.assertEqual(resps, {1: AXI_OKAY, 2: AXI_SLVERR, 3: AXI_OKAY})

    def test_write_applies_at_b_and_errors_do_not(self):
        core = HostMemoryCore(rng=random.Random(2))
        core.set_fixed_latency(100)
        core.inject("write", AXI_SLVERR, match=lambda burst: burst.address == 0x80)
        old = core.memory.read(0x80, 64)
        core.accept_w(0, bytes([1] * 64), (1 << 64) - 1, True)
        core.accept_aw(1, 4, 0x40, 0)
        core.accept_aw(2, 5, 0x80, 0)
        core.accept_w(2, bytes([2] * 64), (1 << 64) - 1, True)
        self.assertNotEqual(core.memory.read(0x40, 64), bytes([1] * 64))
        results = []
        for cycle in range(300):
            b = core.next_b(cycle)
            if b is not None:
                results.append((cycle, b))
        self.assertEqual([r[1] for r in results], [(4, AXI_OKAY), (5, AXI_SLVERR)])
        self.assertEqual(results[0][0], 101)
        self.assertEqual(core.memory.read(0x40, 64), bytes([1] * 64))
        self.assertEqual(core.memory.read(0x80, 64), old)

    def test_read_issued_before_a_write_completes_returns_old_data(self):
        core = HostMemoryCore(rng=random.Random(2))
        core.set_fixed_latency(100)
        old = core.memory.read(0x40, 64)
        core.accept_aw(0, 4, 0x40, 0)
        core.accept_w(0, bytes([7] * 64), (1 << 64) - 1, True)
        core.accept_ar(1, 9, 0x40, 0)
        beats = [core.next_r(cycle) for cycle in range(200)]
        data = [beat[1] for beat in beats if beat is not None]
        self.assertEqual(data, [old])

    def test_held_b(self):
        core = HostMemoryCore(rng=random.Random(2))
        core.set_fixed_latency(10)
        hold = core.hold_writes(lambda write: True)
        core.accept_aw(0, 4, 0x40, 0)
        core.accept_w(0, bytes(64), (1 << 64) - 1, True)
        self.assertIsNone(core.next_b(50))
        core.release(hold)
        self.assertEqual(core.next_b(51), (4, AXI_OKAY))

    def test_reset_drops_everything_in_flight(self):
        core = HostMemoryCore(rng=random.Random(2))
        core.set_fixed_latency(10)
        old = core.memory.read(0x40, 64)
        core.accept_ar(0, 1, 0x0, 0)
        core.accept_aw(0, 4, 0x40, 0)
        core.accept_w(0, bytes([3] * 64), (1 << 64) - 1, True)
        core.reset()
        self.assertTrue(all(core.next_r(cycle) is None for cycle in range(50)))
        self.assertTrue(all(core.next_b(cycle) is None for cycle in range(50)))
        self.assertEqual(core.memory.read(0x40, 64), old)

    def test_protocol_errors(self):
        core = HostMemoryCore(rng=random.Random(2))
        core.accept_ar(0, 1, 0xFC0, 1)
        core.accept_ar(0, 1, 0x20, 0)
        core.accept_ar(0, 1, 0x40, 0, size=5)
        self.assertEqual(len(core.protocol_errors), 3)


class HostRulesTest(unittest.TestCase):
    def setUp(self):
        self.core = HostMemoryCore(rng=random.Random(2))
        self.model = SubsystemModel(self.core.memory.read)
        for name in CONFIGS:
            self.model[name].configure(0x1000_0040 if name == "qpc" else 0x2000_0000 * (1 + CONFIGS[name].ctx),
                                       1 << 12)
        self.rules = AxiRules(self.model)
        self.fills = []
        self.rules.fill_listeners.append(self.fills.append)

    def test_split_read_is_one_fill(self):
        self.model["qpc"].grant(0, OP_READ, 15, 1, 0, 0, 0)
        self.rules.ar(5, 0x005, 0x1000_0F40, 2)
        self.rules.ar(6, 0x005, 0x1000_1000, 0)
        for cycle in range(4):
            self.rules.r(100 + cycle, 0x005, AXI_SLVERR if cycle == 0 else 0, cycle in (2, 3))
        self.assertEqual(self.rules.errors, [])
        self.assertEqual(len(self.fills), 1)
        self.assertEqual(self.fills[0].error, AXI_SLVERR)

    def test_pid_reuse_before_last_piece_is_caught(self):
        self.model["qpc"].grant(0, OP_READ, 15, 1, 0, 0, 0)
        self.model["qpc"].grant(0, OP_READ, 16, 2, 0, 0, 0)
        self.rules.ar(5, 0x005, 0x1000_0F40, 2)
        for cycle in range(3):
            self.rules.r(100 + cycle, 0x005, AXI_SLVERR, cycle == 2)
        self.rules.ar(110, 0x005, 0x1000_1040, 3)
        self.assertTrue(self.rules.errors)

    def test_second_read_of_a_line_is_caught(self):
        self.model["cqc"].grant(0, OP_READ, 3, 1, 0, 0, 0)
        base = self.model["cqc"].table_base
        self.rules.ar(5, 0x081, base + 3 * 64, 0)
        self.rules.ar(6, 0x082, base + 3 * 64, 0)
        self.assertTrue(any("second read" in error for error in self.rules.errors))

    def test_read_during_writeback_is_caught(self):
        model = self.model["cqc"]
        model.grant(0, OP_READ, 3, 1, 0, 0, 0)
        base = model.table_base
        self.rules.aw(5, 0x080, base + 3 * 64, 0)
        self.rules.ar(6, 0x081, base + 3 * 64, 0)
        self.assertTrue(any("awaits B" in error for error in self.rules.errors))

    def test_unrequested_read_is_caught(self):
        self.rules.ar(5, 0x081, self.model["cqc"].table_base + 64, 0)
        self.assertTrue(any("no request waits" in error for error in self.rules.errors))


class Done:
    """Stands in for a client request whose response has or has not come."""

    def __init__(self, status=ST_OK):
        self.status = status


class XlateModelTest(unittest.TestCase):
    KEY = (5 << 8) | 0x42
    BASE = {"mpt": 0x3000_0000, "mtt": 0x4000_0000}

    def setUp(self):
        self.core = HostMemoryCore(rng=random.Random(4))
        self.subsystem = SubsystemModel(self.core.memory.read)
        for cache, base in self.BASE.items():
            self.subsystem[cache].configure(base, 1 << 12)
        self.model = XlateModel(self.subsystem, self.core.memory.read)
        self.put("mpt", 5, mpt_entry(valid=1, key=self.KEY, pd=9, access=0b1111, levels=2, page_shift=12,
                                     virt_base=0x7000_0000, length=0x10_0000, mtt_index=64))
        self.put("mtt", 66, mtt_entry(800))
        self.put("mtt", 802, mtt_entry(0x12345))

    def put(self, cache, index, value):
        cfg = CONFIGS[cache]
        self.core.memory.write(self.BASE[cache] + index * cfg.entry_bytes, value.to_bytes(cfg.entry_bytes, "little"))

    def example(self, **changes):
        values = dict(key=self.KEY, pd=9, access=0b0001, virt_addr=0x7001_2340, length=256)
        values.update(changes)
        return XlRequest(**values)

    def test_interface_example_by_hand(self):
        images = {("mpt", 5): mpt_entry(valid=1, key=self.KEY, pd=9, access=0b1111, levels=2, page_shift=12,
                                        virt_base=0x7000_0000, length=0x10_0000, mtt_index=64),
                  ("mtt", 66): mtt_entry(800), ("mtt", 802): mtt_entry(0x12345)}
        read = lambda cache: lambda index: (ST_OK, images.get((cache, index), 0))
        self.assertEqual(walk_exact(self.example(), read("mpt"), read("mtt")), (XL_OK, 0x1234_5340))

    def test_interface_example_over_host_images(self):
        results, lines = self.model.outcomes(self.example(), 100, 200)
        self.assertEqual(results, {(XL_OK, 0x1234_5340)})
        self.assertEqual(lines, {66 >> 3, 802 >> 3})

    def test_request_packing(self):
        word = XlRequest(key=0xDEAD_BEEF, pd=0, access=0, virt_addr=0, length=0, tag=0xA5).pack()
        self.assertEqual(word >> 156, 0xA5)
        self.assertEqual((word >> 124) & 0xFFFF_FFFF, 0xDEAD_BEEF)
        self.assertEqual(XL_REQ_BITS, 170)
        word = XlRequest(key=0, pd=0, access=0, virt_addr=0, length=0, func=63).pack()
        self.assertEqual(word >> 164, 63)
        self.assertEqual(XlRequest(key=0, pd=0, access=0b1010, virt_addr=0, length=0).pack() >> 96, 0b1010)

    def test_each_check_in_order(self):
        outcome = lambda **changes: self.model.outcomes(self.example(**changes), 0, 50)[0]
        self.assertEqual(outcome(key=self.KEY + 1), {(XL_INVALID_KEY, 0)})
        self.assertEqual(outcome(pd=8, access=0xF), {(XL_PD_MISMATCH, 0)})
        self.assertEqual(outcome(virt_addr=0x6FFF_FFFF, length=1), {(XL_OUT_OF_BOUNDS, 0)})
        self.assertEqual(outcome(virt_addr=0x700F_FFF0, length=32), {(XL_OUT_OF_BOUNDS, 0)})
        self.assertEqual(outcome(virt_addr=0x7001_2FF0, length=32), {(XL_OUT_OF_BOUNDS, 0)})
        self.assertEqual(outcome(virt_addr=0x7001_2FF0, length=16), {(XL_OK, 0x1234_5FF0)})
        self.assertEqual(outcome(length=0, virt_addr=0x7001_2FFF), {(XL_OK, 0x1234_5FFF)})

    def test_access_denied_before_bounds(self):
        self.put("mpt", 5, mpt_entry(valid=1, key=self.KEY, pd=9, access=0b0001, levels=0, page_shift=12,
                                     virt_base=0x1000, length=0x1000, phys_base=0x8000))
        self.assertEqual(self.model.outcomes(self.example(access=0b0010), 0, 9)[0], {(XL_ACCESS_DENIED, 0)})
        self.assertEqual(self.model.outcomes(self.example(virt_addr=0x1800, length=8), 0, 9)[0],
                         {(XL_OK, 0x8800)})

    def test_levels_above_two_and_invalid(self):
        self.put("mpt", 5, mpt_entry(valid=1, key=self.KEY, pd=9, access=0xF, levels=3))
        self.assertEqual(self.model.outcomes(self.example(), 0, 9)[0], {(XL_INVALID_KEY, 0)})
        self.put("mpt", 5, mpt_entry(valid=0, key=self.KEY, pd=9, access=0xF))
        self.assertEqual(self.model.outcomes(self.example(), 0, 9)[0], {(XL_INVALID_KEY, 0)})

    def test_range_errors_map_per_cache(self):
        far = self.example(key=(1 << 20) << 8)
        self.assertEqual(self.model.outcomes(far, 0, 9)[0], {(XL_INVALID_KEY, 0)})
        self.put("mtt", 66, mtt_entry(5000 << 3))
        self.assertEqual(self.model.outcomes(self.example(), 0, 9)[0], {(XL_NOT_PRESENT, 0)})

    def test_index_beyond_24_bits(self):
        self.subsystem["mtt"].configure(self.BASE["mtt"], 1 << 30)
        self.put("mpt", 5, mpt_entry(valid=1, key=self.KEY, pd=9, access=0xF, levels=1, page_shift=12,
                                     virt_base=0, length=1 << 40, mtt_index=(1 << 24) - 2))
        self.put("mtt", (1 << 24) - 1, mtt_entry(0xABC))
        self.assertEqual(self.model.outcomes(self.example(virt_addr=0x1008), 0, 9)[0], {(XL_OK, 0xABC008)})
        self.assertEqual(self.model.outcomes(self.example(virt_addr=0x2000), 0, 9)[0], {(XL_NOT_PRESENT, 0)})

    def test_directory_not_present(self):
        self.put("mtt", 66, mtt_entry(800, present=0))
        self.assertEqual(self.model.outcomes(self.example(), 0, 9)[0], {(XL_NOT_PRESENT, 0)})

    def test_directory_bits_above_23_ignored(self):
        self.put("mtt", 66, mtt_entry((7 << 24) | 800))
        self.assertEqual(self.model.outcomes(self.example(), 0, 9)[0], {(XL_OK, 0x1234_5340)})

    def test_write_inside_the_window_allows_both(self):
        old_leaf = mtt_entry(0x12345)
        self.model.client_write("mtt", 802, 150, 0xFF, mtt_entry(0x55555), Done())
        self.assertEqual(self.model.outcomes(self.example(), 100, 200)[0],
                         {(XL_OK, 0x1234_5340), (XL_OK, 0x5555_5340)})
        self.assertEqual(self.model.outcomes(self.example(), 160, 200)[0], {(XL_OK, 0x5555_5340)})
        self.assertEqual(self.model.outcomes(self.example(), 10, 140)[0], {(XL_OK, 0x1234_5340)})
        self.assertEqual(self.model.values("mtt", 802, 150), {old_leaf})

    def test_failed_write_changes_nothing_and_unknown_write_branches(self):
        self.model.client_write("mtt", 802, 50, 0xFF, mtt_entry(0x1), Done(ST_HOST_ERR))
        self.assertEqual(self.model.outcomes(self.example(), 100, 200)[0], {(XL_OK, 0x1234_5340)})
        unknown = Done(None)
        self.model.client_write("mtt", 802, 60, 0xFF, mtt_entry(0x2), unknown)
        self.assertTrue(self.model.unresolved_writes(100))
        self.assertEqual(self.model.outcomes(self.example(), 100, 200)[0],
                         {(XL_OK, 0x1234_5340), (XL_OK, 0x2340)})

    def test_mpt_write_moves_the_walk(self):
        moved = mpt_entry(valid=1, key=self.KEY, pd=9, access=0b1111, levels=0, virt_base=0x7000_0000,
                          length=0x10_0000, page_shift=20, phys_base=0x9_0000_0000)
        self.model.client_write("mpt", 5, 120, (1 << 64) - 1, moved, Done())
        self.assertEqual(self.model.outcomes(self.example(), 100, 200)[0],
                         {(XL_OK, 0x1234_5340), (XL_OK, 0x9_0001_2340)})
        self.assertEqual(self.model.check(self.example(), 100, 200, XL_OK, 0x9_0001_2341)[:6], "status")

    def test_later_read_cannot_come_before_an_earlier_one(self):
        # The MPT entry goes invalid in cycle 140 and the directory moves in 150, so a walk
        # accepted after 140 can only see the invalid entry
        self.put("mtt", 810, mtt_entry(0x777))
        self.model.client_write("mtt", 66, 150, 0xFF, mtt_entry(808), Done())
        self.assertEqual(self.model.outcomes(self.example(), 100, 200)[0],
                         {(XL_OK, 0x1234_5340), (XL_OK, 0x777_340)})
        self.model.client_write("mpt", 5, 140, 1, 0, Done())
        late = self.model.outcomes(self.example(), 145, 200)[0]
        self.assertEqual(late, {(XL_INVALID_KEY, 0)})

    def test_host_error_and_poison_of_a_walk_read(self):
        self.subsystem["mtt"].fill_done(802 >> 3, 120, 180, True)
        self.assertEqual(self.model.outcomes(self.example(), 100, 200)[0],
                         {(XL_OK, 0x1234_5340), (XL_HOST_ERR, 0)})
        self.assertEqual(self.model.outcomes(self.example(), 190, 300)[0], {(XL_OK, 0x1234_5340)})
        self.subsystem["mpt"].line_state(5).wb_error_cycle = 50
        self.assertEqual(self.model.outcomes(self.example(), 100, 200)[0], {(XL_POISONED, 0)})


class PrefetchRulesTest(HostRulesTest):
    def test_read_of_a_hinted_qpc_line_is_a_prefetch(self):
        model = self.model["qpc"]
        model.hinted.add(20)
        self.rules.ar(5, 0x007, model.line_address(20), 3)
        self.assertEqual(self.rules.errors, [])
        self.rules.ar(6, 0x008, model.line_address(21), 3)
        self.assertTrue(any("no request waits" in error for error in self.rules.errors))

    def test_next_mtt_line_after_two_reads(self):
        model = self.model["mtt"]
        model.grant(0, OP_READ, 8 * 10, 1, 0, 0, 0)
        self.rules.ar(6, 0x201, model.line_address(13), 0)
        self.assertTrue(self.rules.errors)
        self.rules.errors.clear()
        model.grant(0, OP_READ, 8 * 11 + 3, 2, 0, 0, 1)
        self.rules.ar(7, 0x202, model.line_address(12), 0)
        self.assertEqual(self.rules.errors, [])

    def test_prefetch_beyond_the_table_is_caught(self):
        model = self.model["qpc"]
        model.hinted.add(1 << 13)
        self.rules.ar(5, 0x007, model.line_address(1 << 13), 3)
        self.assertTrue(self.rules.errors)

    def test_client_may_join_a_failed_prefetch_chain(self):
        model = self.model["qpc"]
        model.hinted.add(20)
        self.rules.ar(5, 0x007, model.line_address(20), 3)
        model.grant(1, OP_READ, 20, 7, 0, 0, 30)
        late = model.grant(2, OP_READ, 20, 8, 0, 0, 200)
        for beat in range(4):
            self.rules.r(100 + beat, 0x007, AXI_SLVERR, beat == 3)
        self.assertEqual(self.rules.errors, [])
        model.fill_done(20, 5, 103, True)
        model.response(1, 7, ST_HOST_ERR, 0, 106)
        with self.assertRaises(ModelError):
            model.response(2, 8, ST_HOST_ERR, 0, 206)
            model._resolve(late.line)


class MaintenanceModelTest(unittest.TestCase):
    def dirty_line(self, model, line=4, value=5, cycle=10):
        model.grant(0, OP_WRITE, line, 1, ALL_ONES["cqc"], value, cycle)
        model.response(0, 1, ST_OK, value, cycle + 300)
        return value.to_bytes(64, "little")

    def test_invalidate_keeps_the_data(self):
        core, model = make_model()
        self.dirty_line(model)
        command = model.command_queued(OP_INVALIDATE, 4, 4, 400)
        model.writeback_done(4, (5).to_bytes(64, "little"), 600, error=False)
        self.assertEqual(model.command_done(command, ST_OK, 610), [])
        model.grant(1, OP_READ, 4, 2, 0, 0, 700)
        with self.assertRaises(ModelError):
            model.response(1, 2, ST_OK, 0x1234, 1000)

    def test_read_after_invalidate_returns_the_written_data(self):
        core, model = make_model()
        self.dirty_line(model)
        command = model.command_queued(OP_INVALIDATE, 4, 4, 400)
        model.writeback_done(4, (5).to_bytes(64, "little"), 600, error=False)
        model.command_done(command, ST_OK, 610)
        model.grant(1, OP_READ, 4, 2, 0, 0, 700)
        model.response(1, 2, ST_OK, 5, 1000)
        self.assertEqual(model.check_idle(), [])

    def test_range_skips_indices_beyond_the_table(self):
        core, model = make_model(size=16)
        command = model.command_queued(OP_INVALIDATE, 10, 40, 5)
        self.assertEqual(command.lines, list(range(10, 16)))
        mtt_core, mtt = make_model("mtt", size=20)
        command = mtt.command_queued(OP_INVALIDATE, 0, 100, 5)
        self.assertEqual(command.lines, [0, 1, 2])

    def test_host_error_status_needs_a_failed_writeback(self):
        core, model = make_model()
        self.dirty_line(model)
        command = model.command_queued(OP_INVALIDATE, 4, 4, 400)
        model.writeback_done(4, (5).to_bytes(64, "little"), 600, error=False)
        self.assertEqual(len(model.command_done(command, ST_HOST_ERR, 610)), 1)
        second = model.command_queued(OP_WRITEBACK, 0, 0, 700)
        self.assertEqual(len(model.command_done(second, ST_POISONED, 710)), 1)

    def test_failed_command_writeback_poisons_until_a_second_invalidate(self):
        core, model = make_model()
        host = core.memory.read(model.line_address(4), 64)
        self.dirty_line(model)
        command = model.command_queued(OP_INVALIDATE, 4, 4, 400)
        model.writeback_done(4, (5).to_bytes(64, "little"), 600, error=True)
        self.assertEqual(model.command_done(command, ST_HOST_ERR, 610), [])
        model.grant(1, OP_READ, 4, 2, 0, 0, 700)
        model.response(1, 2, ST_POISONED, 0, 705)
        second = model.command_queued(OP_INVALIDATE, 4, 4, 800)
        model.grant(2, OP_READ, 4, 3, 0, 0, 802)
        model.response(2, 3, ST_POISONED, 0, 807)
        self.assertEqual(model.command_done(second, ST_OK, 820), [])
        model.grant(1, OP_READ, 4, 4, 0, 0, 900)
        model.response(1, 4, ST_OK, int.from_bytes(host, "little"), 1200)
        self.assertEqual(model.expected_host(4), host)
        self.assertEqual(model.check_idle(), [])

    def test_poisoned_after_the_drop_completed_is_caught(self):
        core, model = make_model()
        self.dirty_line(model)
        model.writeback_done(4, (5).to_bytes(64, "little"), 600, error=True)
        command = model.command_queued(OP_INVALIDATE, 4, 4, 800)
        model.command_done(command, ST_OK, 820)
        model.grant(1, OP_READ, 4, 4, 0, 0, 900)
        with self.assertRaises(ModelError):
            model.response(1, 4, ST_POISONED, 0, 905)

    def test_flush_may_keep_or_drop_a_poisoned_line(self):
        for dropped in (False, True):
            core, model = make_model()
            host = core.memory.read(model.line_address(4), 64)
            self.dirty_line(model)
            model.writeback_done(4, (5).to_bytes(64, "little"), 600, error=True)
            command = model.command_queued(OP_FLUSH, 0, 0, 800)
            model.command_done(command, ST_OK, 900)
            txn = model.grant(1, OP_READ, 4, 2, 0, 0, 1000)
            self.assertFalse(txn.fixed_latency)
            if dropped:
                model.response(1, 2, ST_OK, int.from_bytes(host, "little"), 1300)
                self.assertEqual(model.expected_host(4), host)
            else:
                model.response(1, 2, ST_POISONED, 0, 1005)
                self.assertIsNone(model.expected_host(4))

    def test_request_waiting_through_failed_writeback_and_invalidate(self):
        for status in (ST_OK, ST_POISONED):
            core, model = make_model()
            host = core.memory.read(model.line_address(4), 64)
            self.dirty_line(model)
            model.grant(1, OP_READ, 4, 2, 0, 0, 550)
            model.writeback_done(4, (5).to_bytes(64, "little"), 600, error=True)
            command = model.command_queued(OP_INVALIDATE, 4, 4, 650)
            self.assertEqual(model.command_done(command, ST_OK, 700), [])
            if status == ST_OK:
                with self.assertRaises(ModelError):
                    model.response(1, 2, ST_OK, int.from_bytes(host, "little"), 720)
                continue
            model.response(1, 2, ST_POISONED, 0, 720)

            # Granted after the invalidate, the read gets the host copy
            model.grant(1, OP_READ, 4, 3, 0, 0, 800)
            model.response(1, 3, ST_OK, int.from_bytes(host, "little"), 900)

    def test_host_error_with_every_slot_poisoned(self):
        for poisoned in (15, 16):
            core, model = make_model()
            for line in range(100, 100 + poisoned):
                self.dirty_line(model, line=line, value=line)
                model.writeback_done(line, line.to_bytes(64, "little"), 500, error=True)
            self.dirty_line(model)
            command = model.command_queued(OP_FLUSH, 0, 0, 600)
            problems = model.command_done(command, ST_HOST_ERR, 700)
            if poisoned < model.cfg.wb_slots:
                self.assertEqual(len(problems), 1)
                continue

            # The line left cached keeps its data, and the host its older copy
            self.assertEqual(problems, [])
            self.assertEqual(model.host_problems(command), [])
            model.grant(1, OP_READ, 4, 2, 0, 0, 800)
            model.response(1, 2, ST_OK, 5, 805)

            # A line the command did write back must be on the host
            self.dirty_line(model, line=5, value=6, cycle=810)
            command = model.command_queued(OP_FLUSH, 0, 0, 1200)
            model.writeback_done(5, (6).to_bytes(64, "little"), 1260, error=False)
            self.assertEqual(model.command_done(command, ST_HOST_ERR, 1300), [])
            self.assertEqual(len(model.host_problems(command)), 1)

    def test_flush_leaves_the_host_current(self):
        core, model = make_model()
        line = self.dirty_line(model)
        command = model.command_queued(OP_FLUSH, 0, 0, 400)
        self.assertEqual(len(model.host_problems(command)), 1)
        core.memory.write(model.line_address(4), line)
        self.assertEqual(model.host_problems(command), [])

    def test_writes_after_the_command_may_be_missing_from_the_host(self):
        core, model = make_model()
        first = self.dirty_line(model)
        command = model.command_queued(OP_WRITEBACK, 0, 0, 400)
        model.grant(1, OP_WRITE, 4, 2, ALL_ONES["cqc"], 6, 450)
        model.response(1, 2, ST_OK, 6, 455)
        core.memory.write(model.line_address(4), first)
        self.assertEqual(model.host_problems(command), [])
        core.memory.write(model.line_address(4), (6).to_bytes(64, "little"))
        self.assertEqual(model.host_problems(command), [])
        core.memory.write(model.line_address(4), bytes(64))
        self.assertEqual(len(model.host_problems(command)), 1)

    def test_forced_unlock_releases_waiters_and_the_owner_unlock_fails(self):
        core, model = make_model("qpc", size=64)
        host = core.memory.read(model.line_address(5), 256)
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.response(0, 1, ST_OK, int.from_bytes(host, "little"), 15)
        model.grant(1, OP_WRITE, 5, 2, 0x1, 0xAB, 20)
        model.grant(2, OP_READ_LOCK, 5, 3, 0, 0, 21)
        model.grant(3, OP_READ, 5, 4, 0, 0, 22)
        command = model.command_queued(OP_FORCE_UNLOCK, 5, 5, 30)
        self.assertIsNone(model.lock_record[0])
        written = (int.from_bytes(host, "little") & ~0xFF) | 0xAB
        model.response(1, 2, ST_OK, written, 40)
        model.response(2, 3, ST_OK, written, 41)
        self.assertEqual(model.lines[5].owner, 2)
        unlock = model.grant(0, OP_WRITE_UNLOCK, 5, 5, ALL_ONES["qpc"], 7, 60, port="unlock")
        self.assertEqual(unlock.early, ST_LOCK_ERR)
        model.response(0, 5, ST_LOCK_ERR, 0, 65)
        model.grant(2, OP_WRITE_UNLOCK, 5, 6, 0, 0, 70, port="unlock")
        model.response(2, 6, ST_OK, written, 75)
        model.response(3, 4, ST_OK, written, 80)
        self.assertEqual(model.command_done(command, ST_OK, 90), [])
        self.assertEqual(model.check_idle(), [])

    def test_waiter_answered_before_the_forced_unlock_is_caught(self):
        core, model = make_model("qpc", size=64)
        host = core.memory.read(model.line_address(5), 256)
        model.grant(0, OP_READ_LOCK, 5, 1, 0, 0, 10)
        model.response(0, 1, ST_OK, int.from_bytes(host, "little"), 15)
        model.grant(1, OP_READ, 5, 2, 0, 0, 20)
        with self.assertRaises(ModelError):
            model.response(1, 2, ST_OK, int.from_bytes(host, "little"), 40)

    def test_forced_unlock_of_an_unlocked_line_does_nothing(self):
        core, model = make_model("qpc", size=64)
        command = model.command_queued(OP_FORCE_UNLOCK, 9, 9, 5)
        model.grant(0, OP_READ_LOCK, 9, 1, 0, 0, 10)
        host = core.memory.read(model.line_address(9), 256)
        model.response(0, 1, ST_OK, int.from_bytes(host, "little"), 300)
        self.assertEqual(model.command_done(command, ST_OK, 20), [])
        self.assertEqual(model.lines[9].owner, 0)
        self.assertEqual(len(model.check_idle()), 1)


class MaintenanceHostTest(unittest.TestCase):
    def two_writes(self, order):
        core = HostMemoryCore(rng=random.Random(2))
        core.set_fixed_latency(10)
        core.write_order = order
        core.accept_aw(0, 0x080, 0x40, 0)
        core.accept_w(0, bytes([1] * 64), (1 << 64) - 1, True)
        core.accept_aw(1, 0x081, 0x40, 0)
        core.accept_w(1, bytes([2] * 64), (1 << 64) - 1, True)
        ids = [b[0] for b in (core.next_b(cycle) for cycle in range(40)) if b is not None]
        return ids, core.memory.read(0x40, 64)

    def test_writes_of_different_ids_in_order(self):
        self.assertEqual(self.two_writes("oldest"), ([0x080, 0x081], bytes([2] * 64)))

    def test_writes_of_different_ids_out_of_order(self):
        self.assertEqual(self.two_writes("newest"), ([0x081, 0x080], bytes([1] * 64)))

    def test_writes_of_one_id_stay_in_order(self):
        core = HostMemoryCore(rng=random.Random(2))
        core.set_fixed_latency(10)
        core.write_order = "newest"
        for cycle, value in ((0, 1), (1, 2)):
            core.accept_aw(cycle, 0x080, 0x40, 0)
            core.accept_w(cycle, bytes([value] * 64), (1 << 64) - 1, True)
        ids = [b for b in (core.next_b(cycle) for cycle in range(40)) if b is not None]
        self.assertEqual(len(ids), 2)
        self.assertEqual(core.memory.read(0x40, 64), bytes([2] * 64))

    def test_second_writeback_of_a_line_in_flight_is_caught(self):
        model = SubsystemModel(HostMemoryCore(rng=random.Random(2)).memory.read)
        model["cqc"].configure(0x2000_0000, 1 << 12)
        rules = AxiRules(model)
        rules.aw(5, 0x080, 0x2000_0000 + 3 * 64, 0)
        rules.aw(9, 0x081, 0x2000_0000 + 3 * 64, 0)
        self.assertTrue(any("second write-back" in error for error in rules.errors))

    def test_writeback_after_the_b_is_allowed(self):
        model = SubsystemModel(HostMemoryCore(rng=random.Random(2)).memory.read)
        model["cqc"].configure(0x2000_0000, 1 << 12)
        model["cqc"].line_state(3)
        rules = AxiRules(model)
        rules.aw(5, 0x080, 0x2000_0000 + 3 * 64, 0)
        rules.w(5, bytes(64), (1 << 64) - 1, 1)
        rules.b(50, 0x080, AXI_OKAY)
        rules.aw(51, 0x081, 0x2000_0000 + 3 * 64, 0)
        self.assertEqual(rules.errors, [])
class SecdedTest(unittest.TestCase):
    def test_widths_match_the_arrays(self):
        from secded import check_bits
        self.assertEqual([check_bits(width) for width in (64, 15, 16, 17, 11)], [8, 6, 6, 6, 5])

    def test_single_corrected_double_detected(self):
        from secded import ERR_DOUBLE, ERR_NONE, ERR_SINGLE, Code
        rng = random.Random(9)
        for width in (11, 15, 64):
            code = Code(width)
            for _ in range(40):
                data = rng.getrandbits(width)
                word = code.encode(data)
                self.assertEqual(code.decode(word), (ERR_NONE, data))
                first, second = rng.sample(range(code.width), 2)
                self.assertEqual(code.decode(word ^ (1 << first)), (ERR_SINGLE, data))
                self.assertEqual(code.decode(word ^ (1 << first) ^ (1 << second))[0], ERR_DOUBLE)


class EventCountTest(unittest.TestCase):
    def test_hits_misses_and_evictions(self):
        core, model = make_model("cqc")
        cfg = model.cfg
        for tag in range(6):
            line = cfg.line_from(3, tag)
            txn = model.grant(0, OP_READ, line, tag, 0, 0, 10 * tag)
            model.fill_done(line, 10 * tag + 1, 10 * tag + 4, False)
            model.response(0, tag, ST_OK, model.entry(model.line_state(line).value, 0), 10 * tag + 8)
        hit = model.grant(1, OP_READ, cfg.line_from(3, 5), 9, 0, 0, 100)
        model.response(1, 9, ST_OK, model.entry(model.line_state(hit.line).value, 0), 105)
        model.grant(2, OP_READ, 1 << 20, 3, 0, 0, 110)
        model.response(2, 3, ST_RANGE_ERR, 0, 115)
        ranges = model.events.ranges()
        self.assertEqual(ranges["miss"], (6, 6))
        self.assertEqual(ranges["hit"], (1, 1))
        self.assertEqual(ranges["merge"], (0, 0))
        self.assertEqual(ranges["eviction"], (2, 2))
        read = {"hit": 1, "miss": 6, "merge": 0, "eviction": 2, "ecc_corrected": 0, "ecc_uncorrected": 0,
                "prefetch_drop": 0}
        self.assertEqual(model.events.compare(read), [])
        self.assertTrue(model.events.compare(dict(read, eviction=3)))
        self.assertTrue(model.events.compare(dict(read, prefetch_drop=1)))

    def test_wrap_after_preset(self):
        core, model = make_model("cqc")
        model.events.preset("hit", 0xFFFF_FFFF)
        line = model.cfg.line_from(4, 1)
        model.grant(0, OP_READ, line, 1, 0, 0, 10)
        model.fill_done(line, 11, 14, False)
        model.response(0, 1, ST_OK, model.entry(model.line_state(line).value, 0), 20)
        for number in range(2):
            model.grant(0, OP_READ, line, 2 + number, 0, 0, 30 + number)
            model.response(0, 2 + number, ST_OK, model.entry(model.line_state(line).value, 0), 35 + number)
        read = {"hit": 1, "miss": 1, "merge": 0, "eviction": 0, "ecc_corrected": 0, "ecc_uncorrected": 0,
                "prefetch_drop": 0}
        self.assertEqual(model.events.compare(read), [])

    def test_ecc_poison_and_drop(self):
        core, model = make_model("cqc")
        line = model.cfg.line_from(5, 1)
        model.grant(0, OP_WRITE, line, 1, ALL_ONES["cqc"], 0x1234, 10)
        model.fill_done(line, 11, 14, False)
        model.response(0, 1, ST_OK, 0x1234, 20)
        model.ecc_poison(line, 30)
        poisoned = model.grant(1, OP_READ, line, 2, 0, 0, 31)
        self.assertTrue(poisoned.fixed_latency)
        model.response(1, 2, ST_POISONED, 0, 36)
        model.grant(1, OP_READ, line, 3, 0, 0, 40)
        with self.assertRaises(ModelError):
            model.response(1, 3, ST_OK, 0x1234, 45)

        other = model.cfg.line_from(6, 1)
        model.grant(0, OP_WRITE, other, 4, ALL_ONES["cqc"], 0x55, 50)
        model.fill_done(other, 51, 54, False)
        model.response(0, 4, ST_OK, 0x55, 60)
        model.ecc_drop_dirty(other)
        host = model.entry(bytes(core.memory.read(model.line_address(other), 64)), 0)
        model.grant(2, OP_READ, other, 5, 0, 0, 70)
        model.response(2, 5, ST_OK, host, 80)

    def test_hits_per_function(self):
        core, model = make_model("mpt")
        line = model.cfg.line_from(7, 1)
        model.grant(0, OP_READ, line, 1, 0, 0, 10, func=5)
        model.fill_done(line, 11, 14, False)
        model.response(0, 1, ST_OK, model.entry(model.line_state(line).value, 0), 20)
        value = model.entry(model.line_state(line).value, 0)
        for number, func in enumerate((5, 9, 9)):
            model.grant(1, OP_READ, line, 2 + number, 0, 0, 30 + number, func=func)
            model.response(1, 2 + number, ST_OK, value, 35 + number)

        # A miss or a hit that waited for its port may count, and a walk read counts under its translation
        model.grant(2, OP_READ, line, 9, 0, 0, 40, func=63)
        model.response(2, 9, ST_OK, value, 49)
        events = model.events
        self.assertEqual(events.func_hit_ranges({9: 1}), {5: (1, 2), 9: (2, 3), 63: (0, 1)})
        read = [0] * 64
        read[5], read[9], read[63] = 1, 2, 1
        self.assertEqual(events.compare_func_hits(read, 4, {9: 1}), [])
        self.assertTrue(events.compare_func_hits(read, 3, {9: 1}))
        read[63], read[9] = 0, 3
        self.assertEqual(events.compare_func_hits(read, 4, {9: 1}), [])
        read[9], read[1] = 2, 1
        self.assertTrue(events.compare_func_hits(read, 4, {9: 1}))

        # A preset moves the function's count only
        core, model = make_model("mpt")
        model.events.preset_func_hit(5, 0xFFFF_FFFF)
        model.grant(0, OP_READ, line, 1, 0, 0, 10, func=5)
        model.fill_done(line, 11, 14, False)
        model.response(0, 1, ST_OK, value, 20)
        model.grant(1, OP_READ, line, 2, 0, 0, 30, func=5)
        model.response(1, 2, ST_OK, value, 35)
        read = [0] * 64
        self.assertEqual(model.events.compare_func_hits(read, 1), [])
        read[5] = 1
        self.assertTrue(model.events.compare_func_hits(read, 1))


if __name__ == "__main__":
    unittest.main()

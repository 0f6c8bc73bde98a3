"""Faults planted in the testbench's own host model and monitors, which the checkers must catch."""

import cocotb

from scenarios import bring_up, fill_set_dirty


@cocotb.test(expect_fail=True)
async def test_checker_corrupt_fill(dut):
    """A bit flipped in every fill beat is caught by the model as wrong read data."""
    env = await bring_up(dut, "test_checker_corrupt_fill", seed=71, watchdog=2000)
    original = env.core.next_r

    def next_r(cycle):
        beat = original(cycle)
        if beat is not None:
            beat = (beat[0], bytes([beat[1][0] ^ 1]) + beat[1][1:], beat[2], beat[3])
        return beat

    env.core.next_r = next_r
    await env.wait_done([env.read("cqc", 0, 5)], 2000)
    await env.final_check()


@cocotb.test(expect_fail=True)
async def test_checker_lost_writeback(dut):
    """Host memory that drops write data is caught by the end-of-test comparison."""
    env = await bring_up(dut, "test_checker_lost_writeback", seed=72, watchdog=2000)
    env.core._apply = lambda write: None
    await fill_set_dirty(env, "mpt", 3, [1, 2, 3, 4])
    await env.final_check()


@cocotb.test(expect_fail=True)
async def test_checker_watchdog(dut):
    """A host that never answers a write-back trips the cycle watchdog."""
    env = await bring_up(dut, "test_checker_watchdog", seed=73, watchdog=700)
    await fill_set_dirty(env, "cqc", 3, [1, 2, 3, 4])
    env.core.hold_writes(lambda write: True)
    await env.final_check()


@cocotb.test(expect_fail=True)
async def test_checker_unmatched_response(dut):
    """A response whose request the monitor no longer holds is reported."""
    env = await bring_up(dut, "test_checker_unmatched_response", seed=74, watchdog=700)
    env.read("srqc", 0, 7)
    await env.cycles(3)
    env.responses["srqc"].outstanding[0].clear()
    await env.final_check()

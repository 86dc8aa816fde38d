"""Scheduler unit tests, AP-lite: 64 sessions and the responder role only."""
import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "sched_unit"))
import sched_scenarios as scenario  # noqa: E402


@cocotb.test()
async def test_sweep_first_access(dut):
    """The sweep holds the window off, and the first access after it is served."""
    await scenario.run_sweep_first_access(dut)


@cocotb.test()
async def test_all_due_one_tick(dut):
    """All 64 sessions start at once and each is issued exactly its exchanges."""
    await scenario.run_all_due_one_tick(dut)


@cocotb.test()
async def test_retries(dut):
    """Missing acknowledgments are re-sent with new tokens up to the limit."""
    await scenario.run_retries(dut)


@cocotb.test()
async def test_abort_queued_and_in_flight(dut):
    """Abort, delete and re-create a queued session and abort one in flight."""
    await scenario.run_abort_queued_and_in_flight(dut)


@cocotb.test()
async def test_initiator_refused(dut):
    """An initiator session cannot be started in this build."""
    await scenario.run_initiator_refused(dut)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic clears every session and the sweep runs again."""
    await scenario.run_reset_mid_traffic(dut)


@cocotb.test()
async def test_backpressure_random(dut):
    """Random losses, aborts and MAC backpressure keep every rule."""
    await scenario.run_backpressure_random(dut)


@cocotb.test()
async def test_follow_up_turnaround(dut):
    """Turnarounds just under and at or over 2^32 ps keep or drop the follow-up stamps."""
    await scenario.run_follow_up_turnaround(dut)


@cocotb.test()
async def test_abort_head_waits_for_space(dut):
    """An abort or delete of the head's session is answered while the head waits for space."""
    await scenario.run_abort_head_waits_for_space(dut)


@cocotb.test()
async def test_abort_head_space_race(dut):
    """Space that returns around an abort of the head's session never issues the old entry."""
    await scenario.run_abort_head_space_race(dut)


@cocotb.test()
async def test_request_valid_in_reset(dut):
    """mac_req_valid is low from the first cycle of a reset."""
    await scenario.run_request_valid_in_reset(dut)

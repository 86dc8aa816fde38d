"""Scheduler unit tests, AP-full: dispatch, bursts, retries, aborts and the wheel."""
import cocotb

import sched_scenarios as scenario


@cocotb.test()
async def test_sweep_first_access(dut):
    """The sweep holds the window off, and the first access after it is served."""
    await scenario.run_sweep_first_access(dut)


@cocotb.test()
async def test_responder_bursts(dut):
    """Responder sessions run their bursts with tokens, follow-ups and burst numbers."""
    await scenario.run_responder_bursts(dut)


@cocotb.test()
async def test_all_due_one_tick(dut):
    """Every session starts at once and each is issued exactly its exchanges."""
    await scenario.run_all_due_one_tick(dut)


@cocotb.test()
async def test_retries(dut):
    """Missing acknowledgments are re-sent with new tokens up to the limit."""
    await scenario.run_retries(dut)


@cocotb.test()
async def test_initiator_nine(dut):
    """Nine initiator bursts share eight averaging slots without a deadlock."""
    await scenario.run_initiators(dut, 9, scenario.seed_of(dut) + 4)


@cocotb.test()
async def test_initiator_sixteen(dut):
    """Sixteen initiator bursts started together all finish."""
    await scenario.run_initiators(dut, 16, scenario.seed_of(dut) + 5)


@cocotb.test()
async def test_initiator_duration(dut):
    """A burst whose peer sends too few frames is closed at its duration."""
    await scenario.run_initiator_duration(dut)


@cocotb.test()
async def test_abort_queued_and_in_flight(dut):
    """Abort, delete and re-create a queued session and abort one in flight."""
    await scenario.run_abort_queued_and_in_flight(dut)


@cocotb.test()
async def test_model_counterexamples(dut):
    """The protocol model's counterexamples: stray and old-generation outcomes."""
    await scenario.run_model_counterexamples(dut)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic clears every session and the sweep runs again."""
    await scenario.run_reset_mid_traffic(dut)


@cocotb.test()
async def test_backpressure_random(dut):
    """Random roles, losses, aborts and MAC backpressure keep every rule."""
    await scenario.run_backpressure_random(dut)


@cocotb.test()
async def test_follow_up_turnaround(dut):
    """Turnarounds just under and at or over 2^32 ps keep or drop the follow-up stamps."""
    await scenario.run_follow_up_turnaround(dut)


@cocotb.test()
async def test_follow_up_dropped_in_window(dut):
    """A dropped follow-up reads as zero in the session window."""
    await scenario.run_follow_up_dropped_in_window(dut)


@cocotb.test()
async def test_start_exchange_range(dut):
    """A start is refused unless the burst has 1 to 32 exchanges."""
    await scenario.run_start_exchange_range(dut)


@cocotb.test()
async def test_abort_head_waits_for_space(dut):
    """An abort or delete of the head's session is answered while the head waits for space."""
    await scenario.run_abort_head_waits_for_space(dut)


@cocotb.test()
async def test_abort_head_space_race(dut):
    """Space that returns around an abort of the head's session never issues the old entry."""
    await scenario.run_abort_head_space_race(dut)


@cocotb.test()
async def test_abort_give_back(dut):
    """Records are given back only as the matcher returns them with a burst's credits."""
    await scenario.run_abort_give_back(dut)


@cocotb.test()
async def test_request_valid_in_reset(dut):
    """mac_req_valid is low from the first cycle of a reset."""
    await scenario.run_request_valid_in_reset(dut)

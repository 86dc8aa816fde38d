"""Top-level test suite of both builds"""

import cocotb

from . import (aborttests, cnttests, exchtests, hosttests, integtests, jointests, meastests,
               pathtests, powertests, ringtests, timeouttests)
from .env import Env

FULL = "full"
LITE = "lite"
BOTH = (FULL, LITE)


async def registers(env):
    await hosttests.check_identity(env)
    await hosttests.check_reset_values(env)
    await hosttests.check_write_rules(env)
    await hosttests.check_sweep(env)


async def first_cycle_after_reset(env):
    await env.host.wait_sweep()
    await hosttests.first_cycle_after_reset(env)


async def reset_in_traffic(env):
    await env.host.wait_sweep()
    await hosttests.reset_in_traffic(env)


async def ring_slverr(env):
    await ringtests.ring_error(env, 2, 2)


async def ring_decerr(env):
    await ringtests.ring_error(env, 3, 0)


# Tests in run order: name, body, builds, environment options.
# The AP-lite environment has no ring and ignores ring_ready, and reset_cycles
# sets how many edges the starting reset lasts.
SUITE = (
    ("registers", registers, BOTH, {}),
    ("time_base", hosttests.check_time_moves, BOTH, {}),
    ("first_cycle_after_reset", first_cycle_after_reset, BOTH, {}),
    ("one_edge_reset", powertests.one_edge_reset, BOTH, {"reset_cycles": 1}),
    ("reset_in_traffic", reset_in_traffic, BOTH, {"req_ready": 0.5, "event_valid": 0.7}),
    ("admission", meastests.admission_drops, BOTH, {}),
    ("unloaded_map_after_reset", meastests.unloaded_map_after_reset, BOTH, {}),
    ("responder_exchange", exchtests.responder_exchange, BOTH, {}),
    ("many_sessions", exchtests.many_sessions, (FULL,), {}),
    ("undetectable_path", exchtests.undetectable_path, BOTH, {}),
    ("undetectable_zero_fallback", pathtests.zero_tones_fallback, BOTH, {}),
    ("undetectable_zero_fit", pathtests.zero_tones_fit, BOTH, {}),
    ("undetectable_quiet_fallback", pathtests.quiet_noise_fallback, BOTH, {}),
    ("undetectable_quiet_fit", pathtests.quiet_noise_fit, BOTH, {}),
    ("noise_alone_20mhz", pathtests.noise_alone_20mhz, BOTH, {}),
    ("noise_alone_80mhz", pathtests.noise_alone_80mhz, (FULL,), {}),
    ("noise_alone_160mhz", pathtests.noise_alone_160mhz, (FULL,), {}),
    ("noise_alone_1024", pathtests.noise_alone_1024, BOTH, {}),
    ("noise_alone_2048", pathtests.noise_alone_2048, (FULL,), {}),
    ("noise_floor_2048_20mhz", pathtests.noise_floor_2048_20mhz, (FULL,), {}),
    ("noise_floor_2048_160mhz", pathtests.noise_floor_2048_160mhz, (FULL,), {}),
    ("noise_floor_2048_fit", pathtests.noise_floor_2048_fit, (FULL,), {}),
    ("noise_floor_1024_40mhz", pathtests.noise_floor_1024_40mhz, BOTH, {}),
    ("noise_floor_1024_80mhz", pathtests.noise_floor_1024_80mhz, BOTH, {}),
    ("calibration_offset_bw3", pathtests.calibration_offset_bw3, (FULL,), {}),
    ("calibration_offset_bw2", pathtests.calibration_offset_bw2, BOTH, {}),
    ("scan_tie", pathtests.scan_tie, BOTH, {}),
    ("wrapped_first_path", exchtests.wrapped_first_path, (FULL,), {}),
    ("saturated_estimate", exchtests.saturated_estimate, (FULL,), {}),
    ("timestamp_wrap", exchtests.timestamp_wrap, (FULL,), {}),
    ("missing_acknowledgments", exchtests.missing_acknowledgments, (FULL,), {}),
    ("backpressure", exchtests.backpressure, BOTH,
     {"req_ready": 0.3, "event_valid": 0.4, "beat_probability": 0.8, "ring_ready": 0.3,
      "axil_ready": 0.5}),
    ("delete_in_flight", exchtests.delete_in_flight, BOTH, {}),
    ("full_ring", exchtests.full_ring, (FULL,), {"ring_ready": 0.6}),
    ("initiator_burst", exchtests.initiator_burst, (FULL,), {}),
    ("initiator_missing_report", exchtests.initiator_missing_report, (FULL,), {}),
    ("accuracy_channel", exchtests.accuracy_channel_exchange, BOTH, {}),
    ("reset_during_exchanges", exchtests.reset_during_exchanges, BOTH, {}),
    ("wrapped_first_path_accuracy", exchtests.wrapped_first_path_accuracy, BOTH, {}),
    ("ring_slverr", ring_slverr, (FULL,), {}),
    ("ring_decerr", ring_decerr, (FULL,), {}),
    ("ring_stray", ringtests.ring_stray, (FULL,), {}),
    ("ring_stop", ringtests.ring_stop, (FULL,), {}),
    ("time_step", exchtests.time_step, BOTH, {}),
    ("exchange_timeout", exchtests.exchange_timeout, BOTH, {}),
    ("abort_in_flight", exchtests.abort_in_flight, BOTH, {}),
    ("initiator_abort", exchtests.initiator_abort, (FULL,), {}),
    ("initiator_invalid_summary", exchtests.initiator_invalid_summary, (FULL,), {}),
    ("drop_no_event", meastests.drop_no_event, BOTH, {}),
    ("backlog_overflow", meastests.backlog_overflow, BOTH, {}),
    ("faded_direct_path", exchtests.faded_direct_path, (FULL,), {}),
    ("size_beyond_build", meastests.size_beyond_build, (LITE,), {}),
    ("map_checks", meastests.map_checks, BOTH, {}),
    ("unloaded_map", meastests.unloaded_map, BOTH, {}),
    ("claim_result_sweep", jointests.claim_result_sweep, BOTH, {}),
    ("follow_up_limit", jointests.follow_up_limit, BOTH, {}),
    ("integrity_registers", integtests.integrity_registers, BOTH, {}),
    ("integrity_lead", integtests.integrity_lead, BOTH, {}),
    ("integrity_spread", integtests.integrity_spread, BOTH, {}),
    ("integrity_prepath", integtests.integrity_prepath, BOTH, {}),
    ("integrity_prepath_wrap", integtests.integrity_prepath_wrap, BOTH, {}),
    ("integrity_interrupt", integtests.integrity_interrupt, BOTH, {}),
    ("integrity_rtt_floor", integtests.integrity_rtt_floor, (FULL,), {}),
    ("counter_events", cnttests.counter_events, BOTH, {}),
    ("counter_results", cnttests.counter_results, BOTH, {}),
    ("integrity_counters", cnttests.integrity_counters, BOTH, {}),
    ("counter_back_to_back", cnttests.counter_back_to_back, BOTH, {}),
    ("matcher_saturation", cnttests.matcher_saturation, BOTH, {}),
    ("counters_across_reset", cnttests.counters_across_reset, BOTH, {}),
    ("counter_read_timing", cnttests.counter_read_timing, BOTH, {}),
    ("initiator_abort_two_open", cnttests.abort_two_open, (FULL,), {}),
    ("initiator_late_report", cnttests.late_report_missing_one, (FULL,), {}),
    ("timeout_ring_held", timeouttests.timeout_ring_held, (FULL,), {}),
    ("timeout_ring_held_responder", timeouttests.timeout_ring_held_responder, (FULL,), {}),
    ("followed_exchange_not_dropped", timeouttests.followed_exchange_not_dropped, (FULL,), {}),
    ("followed_exchange_timeout", timeouttests.followed_exchange_timeout, (FULL,), {}),
    ("frame_takes_free_lane", timeouttests.frame_takes_free_lane, (FULL,), {}),
    ("frame_takes_delivered_lane", timeouttests.frame_takes_delivered_lane, (FULL,), {}),
    ("abort_at_queue_head", aborttests.abort_at_queue_head, BOTH, {}),
    ("abort_behind_frame_enable", aborttests.abort_behind_frame_enable, (FULL,), {}),
    ("abort_behind_frame_slverr", aborttests.abort_behind_frame_slverr, (FULL,), {}),
    ("abort_gives_back_space", aborttests.abort_gives_back_space, (FULL,), {}),
    ("outputs_low_in_reset", aborttests.outputs_low_in_reset, BOTH, {}),
    ("ring_error_stops_writer", aborttests.ring_error_stops_writer, (FULL,), {}),
    ("calibration_read_then_write", aborttests.calibration_read_then_write, BOTH, {}),
)

# Tests whose channels are made to trip an integrity check. In every other test no
# record may carry a cause at the default thresholds.
FLAGGING = {name for name, *_ in SUITE if name.startswith("integrity_")}


def top_test(body, options, may_flag=False):
    options = dict(options)
    reset_cycles = options.pop("reset_cycles", 8)

    async def run(dut):
        env = Env(dut, int(cocotb.RANDOM_SEED), **options)
        await env.start(reset_cycles)
        await body(env)
        env.check_ports()
        if not may_flag:
            assert not env.host.flagged, \
                f"{len(env.host.flagged)} records carry integrity causes, first {env.host.flagged[0]}"

    return run


def add_tests(namespace, build):
    """Define the build's tests, named top_<build>_<test>, in a test module's namespace"""
    for name, body, builds, options in SUITE:
        if build not in builds:
            continue
        test = top_test(body, options, name in FLAGGING)

        # Set the names that cocotb reports and the results file keeps
        test.__name__ = test.__qualname__ = f"top_{build}_{name}"
        test.__module__ = namespace["__name__"]
        namespace[test.__name__] = cocotb.test(test)

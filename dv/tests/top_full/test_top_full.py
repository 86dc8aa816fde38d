"""AP-full top-level tests"""

import cocotb

import tb  # noqa: F401  (puts the model on the path)
from tb import exchtests, hosttests, meastests, ringtests
from tb.env import Env


def seed():
    return int(cocotb.RANDOM_SEED)


@cocotb.test()
async def top_full_registers(dut):
    env = Env(dut, seed())
    await env.start()
    await hosttests.check_identity(env)
    await hosttests.check_reset_values(env)
    await hosttests.check_write_rules(env)
    await hosttests.check_sweep(env)
    env.check_ports()


@cocotb.test()
async def top_full_time_base(dut):
    env = Env(dut, seed())
    await env.start()
    await hosttests.check_time_moves(env)
    env.check_ports()


@cocotb.test()
async def top_full_first_cycle_after_reset(dut):
    env = Env(dut, seed())
    await env.start()
    await env.host.wait_sweep()
    await hosttests.first_cycle_after_reset(env)
    env.check_ports()


@cocotb.test()
async def top_full_reset_in_traffic(dut):
    env = Env(dut, seed(), req_ready=0.5, event_valid=0.7)
    await env.start()
    await env.host.wait_sweep()
    await hosttests.reset_in_traffic(env)
    env.check_ports()


@cocotb.test()
async def top_full_admission(dut):
    env = Env(dut, seed())
    await env.start()
    await meastests.admission_drops(env)
    env.check_ports()


@cocotb.test()
async def top_full_responder_exchange(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.responder_exchange(env)
    env.check_ports()


@cocotb.test()
async def top_full_many_sessions(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.many_sessions(env)
    env.check_ports()


@cocotb.test()
async def top_full_undetectable_path(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.undetectable_path(env)
    env.check_ports()


@cocotb.test()
async def top_full_wrapped_first_path(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.wrapped_first_path(env)
    env.check_ports()


@cocotb.test()
async def top_full_saturated_estimate(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.saturated_estimate(env)
    env.check_ports()


@cocotb.test()
async def top_full_timestamp_wrap(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.timestamp_wrap(env)
    env.check_ports()


@cocotb.test()
async def top_full_missing_acknowledgments(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.missing_acknowledgments(env)
    env.check_ports()


@cocotb.test()
async def top_full_backpressure(dut):
    env = Env(dut, seed(), req_ready=0.3, event_valid=0.4, beat_probability=0.8,
              ring_ready=0.3, axil_ready=0.5)
    await env.start()
    await exchtests.backpressure(env)
    env.check_ports()


@cocotb.test()
async def top_full_delete_in_flight(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.delete_in_flight(env)
    env.check_ports()


@cocotb.test()
async def top_full_full_ring(dut):
    env = Env(dut, seed(), ring_ready=0.6)
    await env.start()
    await exchtests.full_ring(env)
    env.check_ports()


@cocotb.test()
async def top_full_initiator_burst(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.initiator_burst(env)
    env.check_ports()


@cocotb.test()
async def top_full_initiator_missing_report(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.initiator_missing_report(env)
    env.check_ports()


@cocotb.test()
async def top_full_accuracy_channel(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.accuracy_channel_exchange(env)
    env.check_ports()


@cocotb.test()
async def top_full_reset_during_exchanges(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.reset_during_exchanges(env)
    env.check_ports()


@cocotb.test()
async def top_full_wrapped_first_path_accuracy(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.wrapped_first_path_accuracy(env)
    env.check_ports()


@cocotb.test()
async def top_full_ring_slverr(dut):
    env = Env(dut, seed())
    await env.start()
    await ringtests.ring_error(env, 2, 2)
    env.check_ports()


@cocotb.test()
async def top_full_ring_decerr(dut):
    env = Env(dut, seed())
    await env.start()
    await ringtests.ring_error(env, 3, 0)
    env.check_ports()


@cocotb.test()
async def top_full_ring_stray(dut):
    env = Env(dut, seed())
    await env.start()
    await ringtests.ring_stray(env)
    env.check_ports()


@cocotb.test()
async def top_full_ring_stop(dut):
    env = Env(dut, seed())
    await env.start()
    await ringtests.ring_stop(env)
    env.check_ports()


@cocotb.test()
async def top_full_time_step(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.time_step(env)
    env.check_ports()


@cocotb.test()
async def top_full_exchange_timeout(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.exchange_timeout(env)
    env.check_ports()


@cocotb.test()
async def top_full_abort_in_flight(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.abort_in_flight(env)
    env.check_ports()


@cocotb.test()
async def top_full_initiator_abort(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.initiator_abort(env)
    env.check_ports()


@cocotb.test()
async def top_full_initiator_invalid_summary(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.initiator_invalid_summary(env)
    env.check_ports()


@cocotb.test()
async def top_full_drop_no_event(dut):
    env = Env(dut, seed())
    await env.start()
    await meastests.drop_no_event(env)
    env.check_ports()


@cocotb.test()
async def top_full_backlog_overflow(dut):
    env = Env(dut, seed())
    await env.start()
    await meastests.backlog_overflow(env)
    env.check_ports()


@cocotb.test()
async def top_full_faded_direct_path(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.faded_direct_path(env)
    env.check_ports()

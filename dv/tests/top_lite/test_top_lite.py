"""AP-lite top-level tests"""

import cocotb

import tb  # noqa: F401  (puts the model on the path)
from tb import exchtests, hosttests, meastests
from tb.env import Env


def seed():
    return int(cocotb.RANDOM_SEED)


@cocotb.test()
async def top_lite_registers(dut):
    env = Env(dut, seed())
    await env.start()
    await hosttests.check_identity(env)
    await hosttests.check_reset_values(env)
    await hosttests.check_write_rules(env)
    await hosttests.check_sweep(env)
    env.check_ports()


@cocotb.test()
async def top_lite_time_base(dut):
    env = Env(dut, seed())
    await env.start()
    await hosttests.check_time_moves(env)
    env.check_ports()


@cocotb.test()
async def top_lite_first_cycle_after_reset(dut):
    env = Env(dut, seed())
    await env.start()
    await env.host.wait_sweep()
    await hosttests.first_cycle_after_reset(env)
    env.check_ports()


@cocotb.test()
async def top_lite_reset_in_traffic(dut):
    env = Env(dut, seed(), req_ready=0.5, event_valid=0.7)
    await env.start()
    await env.host.wait_sweep()
    await hosttests.reset_in_traffic(env)
    env.check_ports()


@cocotb.test()
async def top_lite_admission(dut):
    env = Env(dut, seed())
    await env.start()
    await meastests.admission_drops(env)
    env.check_ports()


@cocotb.test()
async def top_lite_responder_exchange(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.responder_exchange(env)
    env.check_ports()


@cocotb.test()
async def top_lite_undetectable_path(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.undetectable_path(env)
    env.check_ports()


@cocotb.test()
async def top_lite_backpressure(dut):
    env = Env(dut, seed(), req_ready=0.3, event_valid=0.4, beat_probability=0.8,
              axil_ready=0.5)
    await env.start()
    await exchtests.backpressure(env)
    env.check_ports()


@cocotb.test()
async def top_lite_delete_in_flight(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.delete_in_flight(env)
    env.check_ports()


@cocotb.test()
async def top_lite_accuracy_channel(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.accuracy_channel_exchange(env)
    env.check_ports()


@cocotb.test()
async def top_lite_reset_during_exchanges(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.reset_during_exchanges(env)
    env.check_ports()


@cocotb.test()
async def top_lite_wrapped_first_path_accuracy(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.wrapped_first_path_accuracy(env)
    env.check_ports()


@cocotb.test()
async def top_lite_time_step(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.time_step(env)
    env.check_ports()


@cocotb.test()
async def top_lite_exchange_timeout(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.exchange_timeout(env)
    env.check_ports()


@cocotb.test()
async def top_lite_abort_in_flight(dut):
    env = Env(dut, seed())
    await env.start()
    await exchtests.abort_in_flight(env)
    env.check_ports()


@cocotb.test()
async def top_lite_drop_no_event(dut):
    env = Env(dut, seed())
    await env.start()
    await meastests.drop_no_event(env)
    env.check_ports()


@cocotb.test()
async def top_lite_backlog_overflow(dut):
    env = Env(dut, seed())
    await env.start()
    await meastests.backlog_overflow(env)
    env.check_ports()


@cocotb.test()
async def top_lite_size_beyond_build(dut):
    env = Env(dut, seed())
    await env.start()
    await meastests.size_beyond_build(env)
    env.check_ports()

"""Gate-level runs of a synthesized or routed build: reset from an unknown state, then one responder exchange."""
import cocotb
from cocotb.triggers import FallingEdge

import tb  # noqa: F401  (puts the model on the path)
from swrmodel import exchange as ex
from tb import exchtests
from tb.env import Env

# Outputs that carry a valid, ready or interrupt, each of which must be known from reset on
CONTROL_OUTPUTS = ("mac_req_valid", "mac_txd_ready", "mac_rx_ready", "s_axil_awready",
                   "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid", "irq")
RING_OUTPUTS = ("m_axi_awvalid", "m_axi_wvalid", "m_axi_bready")


def seed():
    return int(cocotb.RANDOM_SEED)


def control_outputs(env):
    return CONTROL_OUTPUTS + (RING_OUTPUTS if env.full else ())


@cocotb.test()
async def gate_reset_from_unknown(dut):
    """Every control output is known after reset and for the cycles that follow"""
    env = Env(dut, seed())
    await env.start()
    names = control_outputs(env)
    for cycle in range(64):
        await FallingEdge(dut.clk)
        unknown = [name for name in names if not getattr(dut, name).value.is_resolvable]
        assert not unknown, f"cycle {cycle} after reset: unknown {', '.join(unknown)}"
    env.log(f"known for 64 cycles after reset: {', '.join(names)}")


@cocotb.test()
async def gate_responder_exchange(dut):
    """One responder session, ToA and ToD bit for bit with the model"""
    env = Env(dut, seed())
    await env.start()
    _, records = await exchtests.run_responders(env, [0], exchanges=3)
    env.check_ports()

    # An invalid record carries no time, so at least one measurement must complete
    complete = [record for record in records
                if isinstance(record, ex.Record) and record.status_name == "XST_COMPLETE"]
    assert complete, "no exchange completed a measurement"
    env.log(f"{len(complete)} completed measurements checked against the model")

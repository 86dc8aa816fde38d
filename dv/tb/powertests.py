"""Power-up with a reset of one clock edge"""

from swrmodel import exchange as ex

from . import exchtests

# One load and one trim of the time base, each stepping the epoch
LOAD_TIME = 0x0000_7FFF_FFF0_0000
TRIM_PS = 1234


async def one_edge_reset(env):
    """Time-base steps and responder exchanges after rst_n was low for one edge

    The environment starts this test with a reset of one edge, so the bound
    checkers see their first cycles out of reset with whatever state power-up
    left behind the reset.
    """
    await env.host.wait_sweep()
    env.log(f"sweep done after a one-edge reset, cycle {env.clock.now()}")

    # Step the epoch by a load and a trim
    await env.host.load_time(LOAD_TIME, env.timeline)
    await env.host.trim_phase(TRIM_PS, env.timeline)
    env.log("time base loaded and trimmed")

    # Run a table read, an IFFT frame and a join per exchange
    _, records = await exchtests.run_responders(env, [0], exchanges=3)
    exchanges = [record for record in records if isinstance(record, ex.Record)]
    assert exchanges, "no exchange record"
    env.log(f"{len(exchanges)} exchange records checked against the model")

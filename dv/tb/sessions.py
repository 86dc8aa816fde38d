"""Session contexts through the host window"""

from dataclasses import dataclass

from . import regs

ACTION_START = 1
ACTION_ABORT = 2
ACTION_DELETE = 3

STATES = ("free", "idle", "wait", "queued", "flight", "live", "close")


@dataclass
class Session:
    burst_period: int = 1000
    burst_duration: int = 0
    retry_limit: int = 2
    min_spacing: int = 1
    exchanges: int = 4
    role: int = 0
    asap: int = 1
    num_bursts: int = 1
    format: int = 0x5A

    def words(self):
        word0 = (self.burst_period & 0xFFFF) | ((self.burst_duration & 0xFFF) << 16) | \
            ((self.retry_limit & 0xF) << 28)
        word1 = (self.min_spacing & 0xFF) | ((self.exchanges & 0x3F) << 8) | \
            ((self.role & 1) << 14) | ((self.asap & 1) << 15) | \
            ((self.num_bursts & 0xFF) << 16) | ((self.format & 0xFF) << 24)
        return word0, word1


def address(session, word):
    return regs.WIN_SESSION + 32 * session + 4 * word


async def configure(host, session, context):
    word0, word1 = context.words()
    await host.write32(address(session, 0), word0)
    await host.write32(address(session, 1), word1)


async def action(host, session, code):
    return await host.write(regs.WIN_ACTION + 4 * session, code)


async def state(host, session):
    word2 = await host.read32(address(session, 2))
    return dict(state=STATES[word2 & 7] if (word2 & 7) < len(STATES) else word2 & 7,
                gen=(word2 >> 3) & 0xF, queued=(word2 >> 7) & 1, token=(word2 >> 8) & 0xFF,
                count=(word2 >> 16) & 0x3F, retries_left=(word2 >> 22) & 0xF,
                linked=(word2 >> 30) & 1)


async def responder(host, session, exchanges=4, **fields):
    context = Session(exchanges=exchanges, **fields)
    await configure(host, session, context)
    resp = await action(host, session, ACTION_START)
    assert resp == 0, f"start of session {session} answered {resp}"
    return context

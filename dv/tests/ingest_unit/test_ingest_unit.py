"""Directed tests of the ingest with the time base's frame table."""
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from swrmodel import ingest as model

MEAS_INVALID = 3
DROP = {"BUSY": 4, "NOEVT": 5, "MAP": 6, "SIZE": 7, "OVFL": 8, "COUNT": 9, "INCMP": 10}
COUNTER = {"BUSY": 0, "NOEVT": 1, "MAP": 2, "SIZE": 3, "OVFL": 4, "COUNT": 5, "INCMP": 6}
WIN_READ, WIN_WRITE, WIN_ACTION = 0, 1, 2


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Bench:
    """Drives the PHY, the IFFT side and the host window one cycle at a time."""

    def __init__(self, dut, seed):
        self.dut = dut
        # Tests differ by their own number and follow the run's seed
        self.rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + seed)
        self.beats = []
        self.ready_prob = 1.0
        self.stall = 0
        self.blocks = []
        self.current = []
        self.aborts = 0
        self.pass_done = 0
        self.chain_stats = []
        self.cycle = 0
        self.maps = {}
        self.descs = {}
        self.high = 0
        self.tx_trigger = None
        self.tx_offsets = ()
        self.tx_cycles = set()
        self.tx_driven = False

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        dut.rst_n.value = 0
        for name in ("tone_valid", "tone_data", "tone_sat", "tone_tag", "tone_chain", "tone_last",
                     "evt_valid", "evt_kind", "evt_tag", "evt_bw", "evt_map", "evt_chain",
                     "evt_toff", "req_valid", "req_tag", "res_valid", "res_tag", "win_req",
                     "win_op", "win_addr", "win_wdata", "out_ready", "replay_valid",
                     "replay_pass", "cmul_valid", "cmul_a_re", "cmul_a_im", "cmul_b_re",
                     "cmul_b_im", "map_valid", "map_log2n", "map_base", "map_tones", "map_taper"):
            getattr(dut, name).value = 0
        dut.enable.value = 1
        dut.gap_limit.value = 1000
        await FallingEdge(dut.clk)
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    async def run(self):
        """Per-cycle driver and monitor, acting at every falling edge."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.stall > 0:
                self.stall -= 1
                ready = 0
            else:
                ready = int(self.rng.random() < self.ready_prob)
            dut.out_ready.value = ready
            if ready and int(dut.out_valid.value):
                self.take_sample()
            if int(dut.abort.value):
                # The IFFT drops the partial block on the pulse, and so does the bench
                self.aborts += 1
                self.current = []
            self.pass_done += int(dut.pass_done.value)
            self.high = max(self.high, int(dut.backlog_level.value))
            if int(dut.chain_valid.value):
                self.chain_stats.append((int(dut.chain_index.value), int(dut.chain_energy.value),
                                         int(dut.chain_peak.value), int(dut.chain_sat.value)))
            # TX timing events planned from the first beat of a chosen tag
            if self.cycle in self.tx_cycles:
                dut.evt_valid.value = 1
                dut.evt_kind.value = 1
                dut.evt_tag.value = 0xED + len(self.tx_cycles) % 2
                dut.evt_bw.value = 0
                dut.evt_chain.value = 0
                self.tx_cycles.discard(self.cycle)
                self.tx_driven = True
            elif self.tx_driven:
                dut.evt_valid.value = 0
                self.tx_driven = False
            if self.beats:
                beat = self.beats.pop(0)
            else:
                beat = None
            if beat is not None and beat[0] == self.tx_trigger:
                self.tx_cycles |= {self.cycle + offset for offset in self.tx_offsets}
                self.tx_trigger = None
            if beat is None:
                dut.tone_valid.value = 0
            else:
                tag, chain, i, q, sat, last = beat
                dut.tone_valid.value = 1
                dut.tone_tag.value = tag
                dut.tone_chain.value = chain
                dut.tone_data.value = ((q & 0xFFFF) << 16) | (i & 0xFFFF)
                dut.tone_sat.value = sat
                dut.tone_last.value = last

    def take_sample(self):
        dut = self.dut
        sample = {"re": sext(int(dut.out_re.value), 16), "im": sext(int(dut.out_im.value), 16),
                  "idx": int(dut.out_idx.value), "last": int(dut.out_last.value),
                  "tag": int(dut.out_tag.value), "chain": int(dut.out_chain.value),
                  "log2n": int(dut.out_log2n.value), "zoom": int(dut.out_zoom.value),
                  "pass": int(dut.out_pass.value), "last_chain": int(dut.out_last_chain.value),
                  "sat": int(dut.out_sat.value), "peak": int(dut.out_peak.value)}
        self.current.append(sample)
        if sample["last"]:
            self.blocks.append(self.current)
            self.current = []

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def window(self, op, addr, data=0):
        dut = self.dut
        dut.win_req.value = 1
        dut.win_op.value = op
        dut.win_addr.value = addr
        dut.win_wdata.value = data
        for _ in range(100):
            await FallingEdge(dut.clk)
            if int(dut.win_ack.value):
                result = (int(dut.win_rdata.value), int(dut.win_err.value))
                dut.win_req.value = 0
                await FallingEdge(dut.clk)
                return result
        raise AssertionError("window access not acknowledged")

    async def program_map(self, index, tone_map, base, valid=True):
        for offset, word in enumerate(tone_map.words()):
            await self.window(WIN_WRITE, (base >> 4) + offset, word)
        self.maps[index] = tone_map
        self.set_descriptor(index, model.Descriptor(valid, tone_map.log2n, base,
                                                    tone_map.tone_count, tone_map.taper))

    def set_descriptor(self, index, desc):
        self.descs[index] = desc
        valid = log2n = bases = tones = taper = 0
        for number, entry in self.descs.items():
            valid |= int(entry.valid) << number
            log2n |= entry.log2n << (4 * number)
            bases |= entry.base << (13 * number)
            tones |= entry.tone_count << (12 * number)
            taper |= entry.taper << (11 * number)
        dut = self.dut
        dut.map_valid.value = valid
        dut.map_log2n.value = log2n
        dut.map_base.value = bases
        dut.map_tones.value = tones
        dut.map_taper.value = taper

    async def rx_event(self, tag, map_index, chains, toff=0, bw=2):
        dut = self.dut
        dut.evt_valid.value = 1
        dut.evt_kind.value = 0
        dut.evt_tag.value = tag
        dut.evt_bw.value = bw
        dut.evt_map.value = map_index
        dut.evt_chain.value = chains - 1
        dut.evt_toff.value = toff & 0xFFFF
        await FallingEdge(dut.clk)
        dut.evt_valid.value = 0
        await self.cycles(4)

    def chain_beats(self, tone_map, amplitude, sat_every=0):
        beats = []
        for number in range(tone_map.tone_count):
            i = self.rng.randrange(-amplitude, amplitude + 1)
            q = self.rng.randrange(-amplitude, amplitude + 1)
            sat = int(sat_every > 0 and number % sat_every == 7)
            beats.append((i, q, sat))
        return beats

    def queue_measurement(self, tag, chains, gap=0):
        """Queue the beats of every chain; chains is a list of beat lists"""
        for chain, beats in enumerate(chains):
            for number, (i, q, sat) in enumerate(beats):
                self.beats.append((tag, chain, i, q, sat, int(number == len(beats) - 1)))
            self.beats.extend([None] * gap)

    async def wait_blocks(self, count, limit=100000):
        for _ in range(limit):
            if len(self.blocks) >= count:
                return
            await FallingEdge(self.dut.clk)
        walk = self.dut.u_dut.u_walk
        raise AssertionError(f"only {len(self.blocks)} of {count} blocks arrived, walk state "
                             f"{walk.state.value} bin {walk.bin.value} taken {walk.taken.value} "
                             f"backlog {int(self.dut.backlog_level.value)} held {walk.words_held.value} "
                             f"fetch {walk.fetch_ptr.value} credit {walk.credit_ok.value} "
                             f"flight {self.dut.u_dut.u_out.in_flight.value} "
                             f"drops {[self.drops(c) for c in COUNTER]}")

    async def claim(self, tag):
        dut = self.dut
        dut.req_valid.value = 1
        dut.req_tag.value = tag
        for _ in range(50):
            await FallingEdge(dut.clk)
            if int(dut.req_ready.value):
                break
        else:
            raise AssertionError(f"claim of {tag:#x} not taken")
        dut.req_valid.value = 0
        for _ in range(20):
            await FallingEdge(dut.clk)
            if int(dut.rsp_valid.value):
                return int(dut.rsp_status.value)
        return None

    async def release(self, tag):
        dut = self.dut
        dut.res_valid.value = 1
        dut.res_tag.value = tag
        await FallingEdge(dut.clk)
        dut.res_valid.value = 0
        await self.cycles(10)
        assert int(dut.busy.value) == 0, "path still busy after the result"
        assert int(dut.grant.value) == 0

    def drops(self, cause):
        return (int(self.dut.drop_count.value) >> (32 * COUNTER[cause])) & 0xFFFFFFFF

    def check_block(self, block, expected, tag, chain, log2n, last_chain, sat, zoom=0, zoom_pass=0):
        n = 1 << log2n
        assert len(block) == n, f"block of {len(block)} samples, expected {n}"
        for j, (sample, (yr, yi)) in enumerate(zip(block, expected)):
            if (sample["re"], sample["im"]) != (yr, yi):
                got = [(s["re"], s["im"]) for s in block]
                near = [k for k, value in enumerate(expected) if value == got[j]]
                self.dut._log.info("bin %d mismatch, got value expected at %s; first bad %s", j, near,
                                   [k for k in range(len(got)) if got[k] != expected[k]][:10])
            assert sample["idx"] == j, f"index {sample['idx']} at position {j}"
            assert (sample["re"], sample["im"]) == (yr, yi), (
                f"chain {chain} pass {zoom_pass} bin {j}: {sample['re']},{sample['im']} "
                f"expected {yr},{yi}")
            assert (sample["tag"], sample["chain"], sample["log2n"]) == (tag, chain, log2n)
            assert (sample["zoom"], sample["pass"]) == (zoom, zoom_pass)
            assert sample["last_chain"] == last_chain
        peak = max(max(abs(yr), abs(yi)) for yr, yi in expected)
        assert block[-1]["peak"] == peak, f"peak {block[-1]['peak']}, expected {peak}"
        assert block[-1]["sat"] == int(sat), f"sat {block[-1]['sat']}, expected {sat}"

    async def run_measurement(self, tag, map_index, chain_count, amplitude, toff, gap=0,
                              replay=True, sat_every=0):
        """Send one measurement, check every block, the replay and the multiplier"""
        dut = self.dut
        tone_map = self.maps[map_index]
        await self.rx_event(tag, map_index, chain_count, toff)
        chains = [self.chain_beats(tone_map, amplitude, sat_every if c == 1 else 0)
                  for c in range(chain_count)]
        expected = model.ingest(tone_map, chains, toff)
        first_block = len(self.blocks)
        first_stat = len(self.chain_stats)
        self.queue_measurement(tag, chains, gap)
        await self.wait_blocks(first_block + chain_count)
        for chain in range(chain_count):
            out = expected.chains[chain]
            self.check_block(self.blocks[first_block + chain], out.samples, tag, chain,
                             tone_map.log2n, int(chain == chain_count - 1), out.sat)
        await self.cycles(20)
        stats = self.chain_stats[first_stat:]
        assert len(stats) == chain_count, f"{len(stats)} chain results"
        for chain, (index, energy, peak, sat) in enumerate(stats):
            out = expected.chains[chain]
            assert (index, energy, peak, sat) == (chain, out.energy, out.input_peak, int(out.sat)), (
                f"chain {chain}: {(index, energy, peak, sat)} expected "
                f"{(chain, out.energy, out.input_peak, int(out.sat))}")
        assert int(dut.best_valid.value) == 1
        assert int(dut.best_chain.value) == expected.best.chain, "best chain differs"
        if not replay:
            return expected
        for zoom_pass in [3, 0, 5, 1, 6, 2, 4, 7]:
            assert int(dut.replay_ready.value) == 1
            done = self.pass_done
            dut.replay_valid.value = 1
            dut.replay_pass.value = zoom_pass
            await FallingEdge(dut.clk)
            dut.replay_valid.value = 0
            before = len(self.blocks)
            await self.wait_blocks(before + 1)
            samples, peak, sat = model.replay_pass(expected.best, tone_map.log2n, zoom_pass)
            self.check_block(self.blocks[before], samples, tag, expected.best.chain,
                             tone_map.log2n, 1, sat, zoom=1, zoom_pass=zoom_pass)
            await self.cycles(3)
            assert self.pass_done == done + 1, "pass_done must pulse once per pass"
        await self.cycles(2)
        assert int(dut.grant.value) == 1, "the multiplier must be lent after pass 7"
        assert int(dut.replay_ready.value) == 0
        await self.check_multiplier()
        return expected

    async def check_multiplier(self):
        dut = self.dut
        operands = [[self.rng.randrange(-(1 << 17), 1 << 17) for _ in range(4)] for _ in range(6)]
        seen = []
        for cycle in range(12):
            if cycle < len(operands):
                a_re, a_im, b_re, b_im = operands[cycle]
                dut.cmul_valid.value = 1
                dut.cmul_a_re.value = a_re & 0x3FFFF
                dut.cmul_a_im.value = a_im & 0x3FFFF
                dut.cmul_b_re.value = b_re & 0x3FFFF
                dut.cmul_b_im.value = b_im & 0x3FFFF
            else:
                dut.cmul_valid.value = 0
            await FallingEdge(dut.clk)
            if int(dut.cmul_out_valid.value):
                seen.append((cycle, sext(int(dut.cmul_p_re.value), 37),
                             sext(int(dut.cmul_p_im.value), 37)))
        dut.cmul_valid.value = 0
        assert len(seen) == len(operands)
        for number, (cycle, p_re, p_im) in enumerate(seen):
            a_re, a_im, b_re, b_im = operands[number]
            assert cycle == number + 2, f"product {number} came after {cycle - number + 1} cycles"
            assert (p_re, p_im) == (a_re * b_re - a_im * b_im, a_re * b_im + a_im * b_re)


def he_map(log2n, edge, inner, taper, null=()):
    take = [k for k in range(-edge, edge + 1) if abs(k) >= inner and k not in null]
    return model.ToneMap.from_bins(log2n, take, null, taper)


@cocotb.test()
async def line_rate_chains(dut):
    """Four chains at line rate with zero fills, stalls, replay and the lent multiplier."""
    bench = Bench(dut, 21)
    await bench.start()
    tone_map = he_map(8, 122, 2, 6, null=(-2, 2))
    await bench.program_map(0, tone_map, 0)
    bench.ready_prob = 0.9
    await bench.run_measurement(0x31, 0, 4, 20000, toff=1234, sat_every=50)
    dut._log.info("256-point, 4 chains: backlog high-water %d", bench.high)
    await bench.release(0x31)
    assert await bench.claim(0x31) == MEAS_INVALID

    big = he_map(11, 1012, 3, 16)
    await bench.program_map(1, big, 1024)
    bench.high = 0
    bench.ready_prob = 1.0
    await bench.rx_event(0x40, 1, 4, toff=-517)
    chains = [bench.chain_beats(big, 8000) for _ in range(4)]
    expected = model.ingest(big, chains, -517)
    first = len(bench.blocks)
    bench.queue_measurement(0x40, chains)
    # Stall the IFFT side at every chain boundary of the output
    for chain in range(4):
        await bench.wait_blocks(first + chain + 1 if chain < 3 else first + 4)
        bench.stall = 60
    for chain in range(4):
        bench.check_block(bench.blocks[first + chain], expected.chains[chain].samples, 0x40, chain,
                          11, int(chain == 3), expected.chains[chain].sat)
    dut._log.info("2048-point, 4 chains at line rate with 60-cycle stalls: backlog high-water %d",
                  bench.high)
    assert int(dut.best_chain.value) == expected.best.chain
    await bench.release(0x40)


@cocotb.test()
async def interleaved_maps(dut):
    """Frames of two tone maps with the same size, alternating."""
    bench = Bench(dut, 22)
    await bench.start()
    map_a = he_map(7, 58, 2, 4)
    map_b = he_map(7, 60, 1, 0, null=(0,))
    await bench.program_map(2, map_a, 2048)
    await bench.program_map(3, map_b, 2048 + 128)
    bench.ready_prob = 0.7
    for frame in range(6):
        tag = 0x80 + frame
        map_index = 2 if frame % 2 == 0 else 3
        await bench.run_measurement(tag, map_index, 2, 30000, toff=bench.rng.randrange(-4000, 4000),
                                    replay=False)
        await bench.release(tag)
        dut._log.info("frame %d with map %d matched", frame, map_index)


@cocotb.test()
async def drops_per_cause(dut):
    """Every admission drop and abandonment, each followed by a good measurement."""
    bench = Bench(dut, 23)
    await bench.start()
    tone_map = he_map(6, 26, 1, 2)
    await bench.program_map(0, tone_map, 0)
    bench.set_descriptor(5, model.Descriptor(False, 6, 0, tone_map.tone_count, 0))
    rng = bench.rng

    async def good(tag):
        dut._log.info("measurement %#x after drops %s", tag,
                      {cause: bench.drops(cause) for cause in COUNTER})
        await bench.run_measurement(tag, 0, 2, 10000, toff=rng.randrange(-900, 900), replay=False)
        await bench.release(tag)

    def beats():
        return bench.chain_beats(tone_map, 1000)

    # No RX event
    bench.queue_measurement(0x10, [beats(), beats()])
    await bench.cycles(150)
    assert bench.drops("NOEVT") == 1 and not bench.blocks
    await good(0x11)

    # Invalid map and a bandwidth beyond the build
    await bench.rx_event(0x12, 5, 2)
    bench.queue_measurement(0x12, [beats(), beats()])
    await bench.rx_event(0x13, 0, 2, bw=3)
    bench.queue_measurement(0x13, [beats(), beats()])
    await bench.cycles(200)
    assert bench.drops("MAP") == 1 and bench.drops("SIZE") == 1
    assert await bench.claim(0x12) == DROP["MAP"]
    assert await bench.claim(0x13) == DROP["SIZE"]

    # A first beat that is not chain 0
    await bench.rx_event(0x14, 0, 2)
    second = beats()
    bench.beats.extend((0x14, 1, i, q, s, int(n == len(second) - 1))
                       for n, (i, q, s) in enumerate(second))
    await bench.cycles(100)
    assert bench.drops("COUNT") == 1 and await bench.claim(0x14) == DROP["COUNT"]
    await good(0x15)

    # A measurement arriving while the path is busy
    blocks = len(bench.blocks)
    await bench.rx_event(0x16, 0, 2)
    await bench.rx_event(0x17, 0, 2)
    bench.queue_measurement(0x16, [beats(), beats()])
    bench.queue_measurement(0x17, [beats(), beats()])
    await bench.cycles(400)
    assert bench.drops("BUSY") == 1 and await bench.claim(0x17) == DROP["BUSY"]
    assert len(bench.blocks) == blocks + 2, "only the first measurement may be sent"
    await bench.release(0x16)

    # A chain that ends early is abandoned whole
    await bench.rx_event(0x18, 0, 2)
    short = beats()[:-3]
    bench.queue_measurement(0x18, [short, beats()])
    await bench.cycles(200)
    assert bench.drops("COUNT") == 2 and bench.aborts == 1
    assert await bench.claim(0x18) == DROP["COUNT"]
    await good(0x19)

    # Tag change before the last chain, then a gap
    await bench.rx_event(0x1A, 0, 2)
    await bench.rx_event(0x1B, 0, 2)
    bench.queue_measurement(0x1A, [beats()])
    bench.queue_measurement(0x1B, [beats(), beats()])
    await bench.cycles(300)
    assert bench.drops("INCMP") == 1 and bench.aborts == 2
    assert bench.drops("BUSY") == 2, "the beat that revealed the tag change is dropped busy"
    assert await bench.claim(0x1A) == DROP["INCMP"]
    assert await bench.claim(0x1B) == DROP["BUSY"]
    dut.gap_limit.value = 50
    await bench.rx_event(0x1C, 0, 2)
    bench.queue_measurement(0x1C, [beats()])
    await bench.cycles(150)
    assert bench.drops("INCMP") == 2 and bench.aborts == 3
    assert await bench.claim(0x1C) == DROP["INCMP"]
    await good(0x1D)

    # Backlog overflow with the IFFT held off
    big = he_map(11, 1012, 3, 0)
    await bench.program_map(1, big, 1024)
    bench.ready_prob = 0.0
    await bench.rx_event(0x1E, 1, 1)
    bench.queue_measurement(0x1E, [bench.chain_beats(big, 100)])
    await bench.cycles(2200)
    bench.ready_prob = 1.0
    assert bench.drops("OVFL") == 1 and bench.aborts == 4
    assert await bench.claim(0x1E) == DROP["OVFL"]
    dut._log.info("backlog filled to %d before the overflow", bench.high)
    bench.blocks.clear()
    bench.current.clear()
    await good(0x1F)
    assert int(dut.cnt_mark_lost.value) == 0
    dut._log.info("drops per cause: %s", {cause: bench.drops(cause) for cause in COUNTER})


@cocotb.test()
async def descriptor_checks(dut):
    """Each descriptor check alone drops the measurement, and each limit itself is admitted."""
    bench = Bench(dut, 29)
    await bench.start()
    tone_map = he_map(6, 26, 1, 2)
    tones = tone_map.tone_count
    await bench.program_map(0, tone_map, 0)

    # Maps at the limits: every bin taken, a taper of half the tones, the end of the code space
    limits = {
        "tone count equal to N": (1, model.ToneMap.from_bins(6, list(range(-32, 32))), 64),
        "taper of half the tones": (2, he_map(6, 26, 1, tones // 2), 128),
        "map ending at the code space": (3, he_map(6, 26, 1, 2), model.CODE_TABLE - 64),
    }
    for name, (index, limit_map, base) in limits.items():
        limit_map.base = base
        await bench.program_map(index, limit_map, base)

    # Descriptors of map 4, each failing one check, and one failing the map and size checks
    good = (True, 6, 0, tones, 2)
    bad = {
        "not valid": ((False,) + good[1:], 2),
        "log2n below 6": ((True, 5, 0, 20, 2), 2),
        "log2n above 11": ((True, 12) + good[2:], 2),
        "no tones": ((True, 6, 0, 0, 0), 2),
        "tone count above N": ((True, 6, 0, 65, 2), 2),
        "taper over half the tones": (good[:4] + (tones // 2 + 1,), 2),
        "map past the code space": ((True, 6, model.CODE_TABLE - 48, tones, 2), 2),
        "bad taper and a bandwidth beyond the build": (good[:4] + (tones // 2 + 1,), 3),
    }
    for number, (name, (fields, bw)) in enumerate(bad.items()):
        desc = model.Descriptor(*fields)
        status = model.admission(desc, 2, bw)
        assert status == "MEAS_DROP_MAP", f"{name}: the model says {status}"
        bench.set_descriptor(4, desc)
        tag = 0x40 + number
        before = {cause: bench.drops(cause) for cause in COUNTER}
        blocks = len(bench.blocks)
        await bench.rx_event(tag, 4, 2, bw=bw)
        bench.queue_measurement(tag, [bench.chain_beats(tone_map, 1000) for _ in range(2)])
        await bench.cycles(200)
        steps = {cause: bench.drops(cause) - before[cause] for cause in COUNTER
                 if bench.drops(cause) != before[cause]}
        assert steps == {"MAP": 1}, f"{name}: drop counts stepped {steps}, expected MAP once"
        assert len(bench.blocks) == blocks, f"{name}: the dropped measurement sent samples"
        assert await bench.claim(tag) == DROP["MAP"], f"{name}: the claim did not read MAP"
        dut._log.info("%s: dropped MEAS_DROP_MAP", name)

    # Each limit admitted and equal to the model
    for number, (name, (index, limit_map, _)) in enumerate(limits.items()):
        status = model.admission(limit_map, 2, 2)
        assert status == "MEAS_PENDING", f"{name}: the model says {status}"
        tag = 0x60 + number
        await bench.run_measurement(tag, index, 2, 4000, toff=bench.rng.randrange(-900, 900),
                                    replay=False)
        await bench.release(tag)
        dut._log.info("%s: admitted and equal to the model", name)
    assert all(bench.drops(cause) == 0 for cause in COUNTER if cause != "MAP")


@cocotb.test()
async def code_window(dut):
    """Window reads and writes of the code RAM, and refused accesses."""
    bench = Bench(dut, 24)
    await bench.start()
    words = {addr: bench.rng.getrandbits(32) for addr in bench.rng.sample(range(512), 40)}
    for addr, word in words.items():
        assert (await bench.window(WIN_WRITE, addr, word))[1] == 0
    for addr, word in words.items():
        assert await bench.window(WIN_READ, addr) == (word, 0)
    assert (await bench.window(WIN_ACTION, 3, 1))[1] == 1
    assert (await bench.window(WIN_READ, 600))[1] == 1
    assert (await bench.window(WIN_WRITE, 512, 5))[1] == 1
    dut._log.info("%d words written and read back, refused accesses flagged", len(words))


@cocotb.test()
async def reset_mid_measurement(dut):
    """Reset in the middle of a chain, then a measurement right after."""
    bench = Bench(dut, 25)
    await bench.start()
    tone_map = he_map(6, 26, 1, 2)
    await bench.program_map(0, tone_map, 0)
    await bench.rx_event(0x50, 0, 2)
    bench.queue_measurement(0x50, [bench.chain_beats(tone_map, 5000) for _ in range(2)])
    await bench.cycles(30)
    dut.rst_n.value = 0
    await bench.cycles(3)
    dut.rst_n.value = 1
    bench.blocks.clear()
    bench.current.clear()
    # A window access in the first cycle after reset
    assert await bench.window(WIN_READ, 0) == (tone_map.words()[0], 0)
    await bench.cycles(200)
    assert int(dut.busy.value) == 0
    assert bench.drops("NOEVT") == 1, "the rest of the measurement has no event after reset"
    assert not bench.blocks
    await bench.run_measurement(0x51, 0, 2, 5000, toff=77, replay=False)
    await bench.release(0x51)
    dut._log.info("reset emptied the path and the next measurement passed")


@cocotb.test()
async def random_measurements(dut):
    """Random sizes, tone sets, tapers, offsets and stalls, with window reads in between."""
    bench = Bench(dut, 26)
    await bench.start()
    rng = bench.rng
    programmed = {}
    for index in range(4):
        log2n = rng.randrange(6, 10)
        n = 1 << log2n
        edge = rng.randrange(n // 4, n // 2 - 2)
        inner = rng.randrange(0, 4)
        null = tuple(rng.sample([k for k in range(-edge, edge + 1) if abs(k) >= inner], 3))
        tone_map = he_map(log2n, edge, inner, 0, null=null)
        tone_map.taper = rng.randrange(0, min(20, tone_map.tone_count // 2))
        base = 1024 * index
        await bench.program_map(index, tone_map, base)
        for offset, word in enumerate(tone_map.words()):
            programmed[(base >> 4) + offset] = word

    async def host_reads():
        for _ in range(60):
            addr = rng.choice(list(programmed))
            assert await bench.window(WIN_READ, addr) == (programmed[addr], 0)
            await bench.cycles(rng.randrange(1, 30))

    reader = cocotb.start_soon(host_reads())
    for frame in range(10):
        index = rng.randrange(4)
        # Slow the IFFT side only where the backlog cannot overflow at line rate
        n = bench.maps[index].n
        bench.ready_prob = rng.choice([1.0, 0.9, 0.5] if n <= 128 else [1.0, 0.9] if n <= 256 else [1.0])
        await bench.run_measurement(0xA0 + frame, index, rng.randrange(1, 5), 32767,
                                    toff=rng.randrange(-32768, 32768),
                                    gap=rng.randrange(0, 40), replay=frame % 3 == 0,
                                    sat_every=rng.choice([0, 30]))
        await bench.release(0xA0 + frame)
        dut._log.info("frame %d: map %d (%d points, taper %d) matched", frame, index,
                      bench.maps[index].n, bench.maps[index].taper)
    await reader


@cocotb.test()
async def one_beat_measurements(dut):
    """One-beat measurements with a new tag every cycle fill the mark queue."""
    bench = Bench(dut, 27)
    await bench.start()
    single = model.ToneMap.from_bins(6, [5])
    await bench.program_map(0, single, 0)
    dut.gap_limit.value = 20
    tags = list(range(0x20, 0x30))
    for tag in tags:
        await bench.rx_event(tag, 0, 2)
    for tag in tags:
        bench.beats.append((tag, 0, 100, -100, 0, 1))
    await bench.cycles(100)
    admitted = bench.drops("INCMP")
    busy = bench.drops("BUSY")
    lost = int(dut.cnt_mark_lost.value)
    assert admitted + busy == len(tags), f"{admitted} abandoned and {busy} busy of {len(tags)}"
    assert lost > 0, "the mark queue must overflow on this pattern"
    assert bench.aborts == admitted and int(dut.busy.value) == 0
    dut._log.info("%d admitted and abandoned, %d dropped busy, %d marks lost", admitted, busy, lost)
    dut.gap_limit.value = 1000
    tone_map = he_map(6, 26, 1, 2)
    await bench.program_map(1, tone_map, 64)
    bench.blocks.clear()
    await bench.run_measurement(0x40, 1, 2, 4000, toff=5, replay=False)
    await bench.release(0x40)


@cocotb.test()
async def long_taper(dut):
    """A 2048-point map with every bin taken and a taper of 1024 tones."""
    bench = Bench(dut, 27)
    await bench.start()
    tone_map = model.ToneMap.from_bins(11, list(range(-1024, 1024)), (), 1024)
    await bench.program_map(0, tone_map, 0)
    await bench.run_measurement(0x61, 0, 1, 12000, toff=-300, replay=False)
    await bench.release(0x61)
    dut._log.info("2048 tones with a 1024-tone taper equal the model")


@cocotb.test()
async def tx_events_at_parameter_reads(dut):
    """TX events that take the frame table's read port from the admission's parameter reads."""
    bench = Bench(dut, 28)
    await bench.start()
    tone_map = he_map(6, 26, 1, 2)
    await bench.program_map(0, tone_map, 0)
    admit = dut.u_dut.u_admit
    late = {"reads": 0, "failed": 0}

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            late["reads"] += int(admit.late2.value)
            late["failed"] += int(admit.retry_failed.value)

    cocotb.start_soon(watch())

    # A TX event in the cycle of the first beat's read: the read comes a cycle later
    bench.tx_trigger, bench.tx_offsets = 0x21, (1,)
    await bench.run_measurement(0x21, 0, 2, 9000, toff=321, replay=False)
    await bench.release(0x21)
    assert late["reads"] == 1 and late["failed"] == 0, late
    dut._log.info("TX event at the first beat: read at step 1, measurement equal to the model")

    # First beats in consecutive cycles around two TX events: the second read misses both steps
    await bench.rx_event(0x32, 0, 2)
    bench.tx_trigger, bench.tx_offsets = 0x31, (1, 3)
    bench.beats.append((0x31, 0, 100, -100, 0, 1))
    bench.queue_measurement(0x32, [bench.chain_beats(tone_map, 1000) for _ in range(2)])
    await bench.cycles(200)
    assert late["failed"] == 1, late
    assert bench.drops("NOEVT") == 1 and bench.drops("BUSY") == 1
    assert await bench.claim(0x32) == DROP["BUSY"]
    assert not int(dut.busy.value)
    dut._log.info("parameter read missed at steps 0 and 1: dropped busy, as specified")
    await bench.run_measurement(0x33, 0, 2, 9000, toff=-45, replay=False)
    await bench.release(0x33)

"""Shared-reference captures checked bit for bit against the model (use cases 2 and 4)."""

from dataclasses import dataclass, field

import numpy as np
import pyuvm
from tbs_model import Channel, Path

import programs
import records
import registers as reg
import stimulus
from env import TestFailure, TopTest, stride_for, watchdog
from stimulus import Stream

MARGIN_BEATS = 64


@dataclass
class CaptureSpec:
    """One single capture: its codes, size and format, and what the transmitters send."""

    length: int
    slots: list
    periods: int = 1
    fmt: int = records.RAW
    floor: int = 0
    noise_start: int = 0
    noise_log2: int = 0
    # One list of (delay, amplitude) paths per transmitter; transmitter k sends code k
    paths: list = field(default_factory=lambda: [[(2.0, 40 + 10j), (5.5, -12 + 20j)]])
    noise_rms: float = 2.0
    random_samples: bool = False
    memory: dict = field(default_factory=dict)
    seed: int = 1

    def registers(self):
        values = programs.capture_registers(self.length, self.slots, self.periods, self.fmt, self.floor,
                                            self.noise_start, self.noise_log2)
        values.update(self.memory)
        return values

    def codes(self):
        return programs.codes_of(self.slots, self.length, self.memory)

    def beats(self, captures=1):
        return captures * self.periods * self.length // 2 + MARGIN_BEATS

    def words(self, beats):
        if self.random_samples:
            return stimulus.random_words(np.random.default_rng(self.seed), beats)
        codes = self.codes()
        sources = [(codes[k], Channel(paths=[Path(delay, amplitude) for delay, amplitude in paths]))
                   for k, paths in enumerate(self.paths)]
        return stimulus.transmitters(sources, beats, noise_rms=self.noise_rms, seed=self.seed)

    def stream_factory(self, captures=1, valid=None):
        beats = self.beats(captures)
        words = self.words(beats)

        def factory(origin):
            flags = np.ones(words.size, dtype=bool) if valid is None else valid(words.size)
            return Stream(words, flags, origin)
        return factory


class CaptureTest(TopTest):
    """Runs capture specs one after another as single captures on one ring."""

    async def setup_ring(self, fmt, length, codes, slots=None):
        stride = stride_for(fmt, length, codes)
        await self.env.ring.configure(self.ring_base, stride, slots or self.ring_slots)
        self.env.ring.run()

    async def setup_ring_for(self, specs, slots=None):
        stride = max(stride_for(spec.fmt, spec.length, len(spec.slots)) for spec in specs)
        await self.env.ring.configure(self.ring_base, stride, slots or self.ring_slots)
        self.env.ring.run()

    async def single(self, spec, limit=None):
        env = self.env
        await env.program(spec.registers())
        run = await env.start_run(spec.stream_factory(), kind=reg.RUN_SINGLE)
        limit = limit or 4 * spec.periods * spec.length + 8 * spec.length * len(spec.slots) * -(-spec.length // 128) + 4000
        await env.wait_records([run.sequence_start], limit)
        await env.regs.wait_state(reg.STATE_IDLE, limit=limit)
        return run

    async def wait_starts(self, run, captures, span, limit=6000):
        """Wait until a continuous run has started `captures` captures.

        A run is stopped once this returns rather than once its records are read. A record is
        published up to 1,600 to 2,700 cycles after its capture ends (the ring-size rule), and the stream must still carry
        the capture that is open at the STOP to its end, or the run stays in STOPPING.
        """
        env = self.env
        await env.ticker.until(run.start_cycle + int((captures - 1) * span))
        deadline = env.ticker.cycle + int(2 * span) + limit
        while await env.regs.read("CAPTURES_STARTED") - run.sequence_start < captures:
            if env.scoreboard.errors:
                raise TestFailure(env.scoreboard.errors[0])
            if env.ticker.cycle > deadline:
                started = await env.regs.read("CAPTURES_STARTED") - run.sequence_start
                raise TestFailure(f"only {started} of {captures} captures started by cycle {env.ticker.cycle}")
            await env.ticker.wait(8)

    async def stop_run(self, span, poll=4):
        """STOP, then wait for IDLE."""
        env = self.env
        await env.regs.control(reg.STOP)
        stopped = env.ticker.cycle
        stream = env.converter.stream
        try:
            await env.regs.wait_state(reg.STATE_IDLE, limit=int(4 * span) + 20_000, poll=poll)
        except TestFailure as failure:
            # STOPPING waits for the open capture, which no cycle with adc_valid low advances
            if stream is not None and stream.end < env.ticker.cycle:
                raise TestFailure(f"{failure}; the testbench's converter stream ended at cycle {stream.end}, "
                                  f"{stream.end - stopped} cycles after the STOP at {stopped}, so the capture "
                                  f"open at the STOP may never have ended") from failure
            raise
        return stopped

    async def run_specs(self, specs):
        await self.setup_ring_for(specs)
        runs = []
        for spec in specs:
            self.logger.info(f"capture N={spec.length} K={len(spec.slots)} P={spec.periods} format {spec.fmt}")
            runs.append(await self.single(spec))
        await self.env.settle()
        self.env.scoreboard.check_received([run.sequence_start for run in runs])
        return runs


@pyuvm.test(**watchdog(60_000))
class BringUp(CaptureTest):
    """One raw capture of a 15-chip m-sequence through a two-path channel."""

    async def scenario(self):
        await self.run_specs([CaptureSpec(15, [programs.mseq(4)], periods=2, noise_rms=0.0)])


@pyuvm.test(**watchdog(150_000))
class RawMsequences(CaptureTest):
    """Raw CIRs of m-sequences, N odd and even from 15 to 255, P from 1 to 256, K = 1 and 2."""

    async def scenario(self):
        rng = np.random.default_rng(11)
        specs = [
            CaptureSpec(15, [programs.mseq(4)], periods=1),
            CaptureSpec(31, [programs.mseq(5, seed=7)], periods=3, paths=[stimulus.random_paths(rng, 3, 20, 50)]),
            CaptureSpec(62, [programs.mseq(6, seed=5)], periods=5, noise_start=10, noise_log2=3),
            CaptureSpec(63, [programs.mseq(6, seed=1), programs.mseq(6, seed=33)], periods=2,
                        paths=[stimulus.random_paths(rng, 2, 30, 40), stimulus.random_paths(rng, 2, 30, 40)]),
            CaptureSpec(127, [programs.mseq(7, seed=90)], periods=2, paths=[stimulus.random_paths(rng, 4, 60, 40)]),
            CaptureSpec(200, [programs.mseq(8, seed=3)], periods=1, noise_start=150, noise_log2=6),
            CaptureSpec(255, [programs.mseq(8, seed=200)], periods=1, paths=[stimulus.random_paths(rng, 5, 100, 40)]),
            CaptureSpec(300, [programs.mseq(9, seed=77)], periods=1, paths=[stimulus.random_paths(rng, 3, 200, 40)]),
            CaptureSpec(15, [programs.mseq(4, seed=9)], periods=256, noise_rms=20.0),
        ]
        await self.run_specs(specs)


@pyuvm.test(**watchdog(150_000))
class RawGoldAndMemory(CaptureTest):
    """Raw CIRs of Gold codes and of binary and ternary code-memory codes, K = 1 to 3."""

    async def scenario(self):
        rng = np.random.default_rng(12)
        ternary = programs.ternary_code(rng, 200)
        wrapped = programs.ternary_code(rng, 100, zeros=0.0)
        binary = programs.ternary_code(rng, 16, zeros=0.0)
        memory = {}
        memory.update(programs.code_memory_registers(ternary, base=0))
        memory.update(programs.code_memory_registers(wrapped, base=1000))
        memory_16 = programs.code_memory_registers(binary, base=512)
        gold5 = programs.gold(5, 0b10010, 0b11110, seed_a=1, seed_b=5)
        specs = [
            CaptureSpec(127, [programs.gold7(1, 1), programs.gold7(1, 17), programs.gold7(3, 99)], periods=4,
                        paths=[stimulus.random_paths(rng, 2, 40, 30), stimulus.random_paths(rng, 2, 40, 30),
                               stimulus.random_paths(rng, 2, 40, 30)]),
            CaptureSpec(200, [programs.memory(0)], periods=3, memory=memory,
                        paths=[stimulus.random_paths(rng, 3, 50, 40)]),
            CaptureSpec(100, [programs.memory(1000), programs.memory(0)], periods=2, memory=memory,
                        paths=[stimulus.random_paths(rng, 2, 50, 40), stimulus.random_paths(rng, 2, 50, 40)]),
            CaptureSpec(16, [programs.memory(512)], periods=16, memory=memory_16),
            CaptureSpec(31, [gold5], periods=256, noise_rms=10.0),
        ]
        await self.run_specs(specs)


@pyuvm.test(**watchdog(150_000))
class FourCodesWithFloorRemoval(CaptureTest):
    """K = 4 of mixed kinds with floor removal, including slots whose code sum is not +1 or -1 (flag 7)."""

    async def scenario(self):
        rng = np.random.default_rng(13)
        chips = programs.ternary_code(rng, 63, zeros=0.1)
        memory = programs.code_memory_registers(chips, base=300)
        gold6 = programs.gold(6, 0b100001, 0b110011, seed_a=1, seed_b=9)
        specs = [
            CaptureSpec(63, [programs.mseq(6), gold6, programs.memory(300), programs.mseq(6, seed=40)], periods=8,
                        floor=0b1111, memory=memory,
                        paths=[stimulus.random_paths(rng, 2, 30, 25) for _ in range(4)]),
            CaptureSpec(15, [programs.mseq(4, seed=s) for s in (1, 2, 4, 8)], periods=16, floor=0b1111,
                        paths=[[(1.0, 30 + 5j)], [(4.5, -20 + 9j)], [(7.0, 11j)], [(9.25, 15)]]),
            CaptureSpec(127, [programs.mseq(7, seed=5), programs.gold7(2, 3), programs.mseq(7, seed=77),
                              programs.gold7(4, 5)], periods=2, floor=0b0111, fmt=records.TAP_FLOAT,
                        paths=[stimulus.random_paths(rng, 2, 60, 30) for _ in range(4)]),
        ]
        await self.run_specs(specs)


@pyuvm.test(**watchdog(150_000))
class FloatFormats(CaptureTest):
    """Per-tap and block float bit for bit, each tap within half a mantissa ulp of the raw tap."""

    async def scenario(self):
        rng = np.random.default_rng(14)
        wide = [(3.0, 90 + 20j), (40.0, 0.3 + 0.2j), (41.5, 2 - 1j), (100.0, 0.05j)]
        specs = [
            CaptureSpec(255, [programs.mseq(8, seed=17)], periods=64, fmt=records.TAP_FLOAT, paths=[wide],
                        noise_rms=0.3, noise_start=20, noise_log2=7),
            CaptureSpec(255, [programs.mseq(8, seed=17)], periods=64, fmt=records.BLOCK_FLOAT, paths=[wide],
                        noise_rms=0.3),
            CaptureSpec(61, [programs.mseq(6, seed=3), programs.gold(6, 0b100001, 0b110011, 2, 7)], periods=16,
                        fmt=records.BLOCK_FLOAT, paths=[stimulus.random_paths(rng, 3, 30, 60) for _ in range(2)]),
            CaptureSpec(15, [programs.mseq(4, seed=3)], periods=256, fmt=records.TAP_FLOAT, random_samples=True,
                        seed=5),
            CaptureSpec(100, [programs.mseq(7, seed=11)], periods=8, fmt=records.BLOCK_FLOAT, random_samples=True,
                        seed=6),
            CaptureSpec(33, [programs.mseq(5, seed=2)], periods=1, fmt=records.TAP_FLOAT, noise_rms=0.0,
                        paths=[[(0.0, 0.4 + 0.3j)]]),
            CaptureSpec(15, [programs.mseq(4, seed=s) for s in (1, 3, 5, 7)], periods=8, fmt=records.BLOCK_FLOAT,
                        random_samples=True, seed=7),
            CaptureSpec(16, [programs.gold(4, 0b1001, 0b1100, 1, 3)], periods=8, fmt=records.TAP_FLOAT),
            CaptureSpec(127, [programs.gold7(1, 1), programs.gold7(1, 17), programs.gold7(3, 99)], periods=4,
                        fmt=records.TAP_FLOAT, paths=[stimulus.random_paths(rng, 2, 40, 30) for _ in range(3)]),
        ]
        await self.run_specs(specs)
        if self.env.scoreboard.float_checks == 0:
            raise TestFailure("no float tap was decoded")


@pyuvm.test(**watchdog(100_000))
class SinglePathFloorRemoval(CaptureTest):
    """A single path on a chip instant with floor removal: one tap equals (N + 1) h, every other tap is 0."""

    async def scenario(self):
        cases = [(127, 7, 9.0, 30 + 17j, 4), (255, 8, 200.0, -45 + 3j, 2), (15, 4, 0.0, 120 - 64j, 16)]
        specs = [CaptureSpec(length, [programs.mseq(degree, seed=5)], periods=periods, floor=1, noise_rms=0.0,
                             paths=[[(delay, amplitude)]])
                 for length, degree, delay, amplitude, periods in cases]
        runs = await self.run_specs(specs)
        for run, (length, _, delay, amplitude, periods) in zip(runs, cases):
            record = self.env.scoreboard.received[run.sequence_start]
            _, codes = records.parse(record.data)
            taps_i, taps_q = codes[0].decoded()
            peak = int(delay)
            chip = (4 * round(amplitude.real), 4 * round(amplitude.imag))
            want = ((length + 1) * periods * chip[0], (length + 1) * periods * chip[1])
            if (taps_i[peak], taps_q[peak]) != want:
                raise TestFailure(f"N={length}: tap {peak} is ({taps_i[peak]}, {taps_q[peak]}), expected {want}")
            others = [t for t in range(length) if t != peak and (taps_i[t] or taps_q[t])]
            if others:
                raise TestFailure(f"N={length}: taps {others[:8]} are not zero with floor removal")


@pyuvm.test(**watchdog(100_000))
class TwoTransmitters(CaptureTest):
    """Use case 4: two degree-7 Gold codes from two transmitters, K = 2, cross-talk included."""

    async def scenario(self):
        channel_a = [(3.0, 35 + 5j), (7.25, -10 + 8j), (30.5, 4 - 3j)]
        channel_b = [(20.5, 25 - 12j), (22.0, 9j)]
        slots = [programs.gold7(1, 1), programs.gold7(1, 45)]
        specs = [
            CaptureSpec(127, slots, periods=16, paths=[channel_a, channel_b], noise_rms=3.0),
            CaptureSpec(127, slots, periods=16, paths=[channel_a, channel_b], noise_rms=3.0, fmt=records.TAP_FLOAT,
                        seed=2),
        ]
        await self.run_specs(specs)


@pyuvm.test(**watchdog(200_000))
class Code1023(CaptureTest):
    """The 1023-chip case: one raw capture of a degree-10 m-sequence."""

    async def scenario(self):
        rng = np.random.default_rng(15)
        spec = CaptureSpec(1023, [programs.mseq(10, seed=0x155)], periods=2, paths=[stimulus.random_paths(rng, 4, 300, 40)],
                           noise_start=500, noise_log2=9)
        await self.run_specs([spec])


@pyuvm.test(**watchdog(200_000))
class Code1024(CaptureTest):
    """N = 1024, the largest code, from a degree-10 LFSR restarted after 1024 chips, in block float."""

    async def scenario(self):
        rng = np.random.default_rng(17)
        spec = CaptureSpec(1024, [programs.mseq(10, seed=0x2F0)], periods=1, fmt=records.BLOCK_FLOAT,
                           paths=[stimulus.random_paths(rng, 3, 300, 40)])
        await self.run_specs([spec])


@pyuvm.test(**watchdog(60_000))
class SampleGaps(CaptureTest):
    """adc_valid gaps: the chain only moves on valid beats, a gap inside a capture sets its flag, one between two captures sets neither."""

    async def scenario(self):
        env = self.env
        rng = np.random.default_rng(16)
        spec = CaptureSpec(63, [programs.mseq(6, seed=19)], periods=4, paths=[stimulus.random_paths(rng, 3, 30, 40)])
        beats_per_capture = spec.periods * spec.length // 2

        def valid(size):
            flags = np.ones(size, dtype=bool)
            flags[1:300] = rng.random(299) >= 0.04
            # One gap right after the last beat of capture 3
            boundary = int(np.nonzero(np.cumsum(flags) == 4 * beats_per_capture)[0][0]) + 1
            flags[boundary] = False
            return flags

        await self.setup_ring(records.RAW, 63, 1)
        await env.program(spec.registers())
        run = await env.start_run(spec.stream_factory(7, valid=valid), kind=reg.RUN_COUNTED, count=6)
        await env.wait_records(range(run.sequence_start, run.sequence_start + 6), 10_000)
        await env.regs.wait_state(reg.STATE_IDLE, limit=2000)
        await env.settle()
        flags = [bool(env.scoreboard.received[run.sequence_start + index].header.flags & records.FLAG_SAMPLE_GAP)
                 for index in range(6)]
        if not flags[0] or flags[3] or flags[4]:
            raise TestFailure(f"sample-gap flags {flags}: expected capture 0 flagged and captures 3 and 4 clear")

"""Records of the reset configuration against a ring whose stride is below their size."""

import numpy as np
import pyuvm
from tbs_model import Channel, Path

import programs
import records
import registers as reg
import stimulus
from env import Run, TestFailure, TopTest, stride_for, watchdog
from stimulus import Stream

RING_STRIDE = 192
RING_SLOTS = 8
RESET_CAPTURES = 3
RESET_RUN_BEATS = 600
COMMITTED_LENGTH = 15
COMMITTED_PERIODS = 2


def shared_reference_stream(slots, length, beats, seed):
    """A factory of one transmitter's code through a two-path channel, no noise."""
    codes = programs.codes_of(slots, length)
    channel = Channel(paths=[Path(2.0, 40 + 10j), Path(5.5, -12 + 20j)])
    words = stimulus.transmitters([(codes[0], channel)], beats, noise_rms=0.0, seed=seed)

    def factory(origin):
        return Stream(words, np.ones(words.size, dtype=bool), origin)
    return factory


@pyuvm.test(**watchdog(80_000))
class ResetSetOverStride(TopTest):
    """RING_INIT to 192-byte slots before any commit, so the reset set's raw records of N = 255
    do not fit. Single runs on that set write nothing at all and count every capture as
    discarded. A commit of a 12-beat set then fits the stride, and its first record carries the
    discards and matches the model bit for bit."""

    ring_base = 0x21_4000_0000

    async def scenario(self):
        env = self.env
        regs = env.regs
        memory = env.memory.model
        reset_size = records.record_size(records.RAW, 255, 1)
        if not RING_STRIDE < reset_size:
            raise TestFailure(f"reset record of {reset_size} bytes fits the {RING_STRIDE}-byte stride")

        # Ring set up before any commit, which the RING_INIT check lets through
        await env.ring.configure(self.ring_base, RING_STRIDE, RING_SLOTS)
        env.ring.run()

        # Single runs on the reset set
        factory = shared_reference_stream([programs.mseq(8)], 255, RESET_RUN_BEATS, seed=21)
        first_origin = None
        for _ in range(RESET_CAPTURES):
            await regs.write("RUN_CONTROL", reg.RUN_SINGLE)
            env.converter.play(None)
            await regs.control(reg.START)
            await regs.wait_state(reg.STATE_RUN)
            origin = env.ticker.cycle + env.rng.randint(2, 6)
            first_origin = first_origin if first_origin is not None else origin
            env.converter.play(factory(origin))
            await regs.wait_state(reg.STATE_IDLE, limit=4000)
        await env.settle()

        if memory.issued or memory.memory:
            raise TestFailure(f"{memory.issued} bursts and {len(memory.memory)} beats written while "
                              f"every record was over the stride")
        counts = {name: await regs.read(name) for name in
                  ("CAPTURES_STARTED", "CAPTURES_DROPPED", "RECORDS_PUBLISHED", "RECORDS_DISCARDED",
                   "RING_PRODUCER")}
        expected = {"CAPTURES_STARTED": RESET_CAPTURES, "CAPTURES_DROPPED": 0, "RECORDS_PUBLISHED": 0,
                    "RECORDS_DISCARDED": RESET_CAPTURES, "RING_PRODUCER": 0}
        if counts != expected:
            raise TestFailure(f"after the reset-set runs {counts}, expected {expected}")
        irq = await regs.read("IRQ_STATUS")
        if not irq & reg.IRQ_DISCARD or irq & reg.IRQ_RECORD:
            raise TestFailure(f"IRQ_STATUS {irq:#x} after discards only")

        # The discarded captures hold sequence numbers 0..2, so the scoreboard expects the first
        # record after them to count them as discarded
        env.scoreboard.add_run(Run(None, first_origin, None, None, env.sequence, RESET_CAPTURES,
                                   captures=[]))
        env.sequence += RESET_CAPTURES
        env.scoreboard.gap_policy = "discard"

        # A set whose record fills a slot exactly
        slots = [programs.mseq(4)]
        if stride_for(records.RAW, COMMITTED_LENGTH, len(slots)) != RING_STRIDE:
            raise TestFailure("the committed set's record does not fill the slot")
        await env.program(programs.capture_registers(COMMITTED_LENGTH, slots, COMMITTED_PERIODS, records.RAW))
        status = await regs.status()
        if status & reg.COMMIT_ERROR:
            raise TestFailure(f"commit of a {RING_STRIDE}-byte record refused (STATUS {status:#x})")

        beats = COMMITTED_PERIODS * COMMITTED_LENGTH // 2 + 64
        run = await env.start_run(shared_reference_stream(slots, COMMITTED_LENGTH, beats, seed=22),
                                  kind=reg.RUN_SINGLE)
        await env.wait_records([run.sequence_start], 8000)
        await regs.wait_state(reg.STATE_IDLE, limit=4000)
        await env.settle()
        env.scoreboard.check_received([run.sequence_start])

        header = env.scoreboard.received[run.sequence_start].header
        if header.discarded != RESET_CAPTURES or not header.flags & records.FLAG_DISCARDED:
            raise TestFailure(f"record {run.sequence_start} counts {header.discarded} discards, "
                              f"flags {header.flag_names()}")
        published = await regs.read("RECORDS_PUBLISHED")
        discarded = await regs.read("RECORDS_DISCARDED")
        if (published, discarded) != (1, RESET_CAPTURES):
            raise TestFailure(f"RECORDS_PUBLISHED {published}, RECORDS_DISCARDED {discarded}")
        self.logger.info(f"{RESET_CAPTURES} reset-set records of {reset_size} bytes discarded, record "
                         f"{run.sequence_start} published with their count")

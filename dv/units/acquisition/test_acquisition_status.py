"""Unit tests of tbs_acquisition: ACQ_STATUS, ACQ_PHASE and code lock change together."""

import numpy as np
import cocotb

from tbs_model import acquisition as model
from tbs_model import codes

from acquisition_bench import AcquisitionBench, code_signal, compare_result, samples_for_dwells


def watch_status(bench):
    """Record the status and the lock that control would read in every cycle."""
    seen = []
    observe = bench.observe

    def observe_and_record():
        observe()
        status = bench.status()
        seen.append((bench.cycle, status["state"], status["phase"], status["run_count"],
                     int(bench.dut.acquisition_control_lock.value)))

    bench.observe = observe_and_record
    return seen


def check_one_event(seen, expected, where):
    """The locked state, the phase and the lock appear in one cycle and leave in one cycle."""
    rises = [index for index in range(1, len(seen)) if seen[index][4] and not seen[index - 1][4]]
    assert len(rises) == 1, f"{where}: lock rose {len(rises)} times"
    for cycle, state, phase, _, lock in seen:
        assert (state == model.STATE_LOCKED) == bool(lock), (
            f"{where}: cycle {cycle}: ACQ_STATUS state {state} with code lock {lock}")
        if lock:
            assert phase == expected.phase, (
                f"{where}: cycle {cycle}: ACQ_PHASE {phase} in lock, model {expected.phase}")
    for before, after in zip(seen, seen[1:]):
        if after[2] != before[2]:
            assert after[4] and not before[4] or after[2] == 0, (
                f"{where}: cycle {after[0]}: ACQ_PHASE moved from {before[2]} to {after[2]} "
                "outside the rise of lock")


@cocotb.test()
async def test_status_with_lock(dut):
    """Lock declared at the search dwell (LOCK_COUNT 1) and after verification (2 and 3), with a
    41-chip memory code and a 127-chip m-sequence. In every cycle ACQ_STATUS shows the locked state
    exactly while code lock is high, and ACQ_PHASE holds the model's phase whenever it is. A loss
    then takes the state and the lock down together."""
    bench = AcquisitionBench(dut, seed=21)
    await bench.start()
    memory_code = np.random.default_rng(41).choice([-1, 1], size=41)
    cases = [(memory_code, True, lock_count, 19 + lock_count) for lock_count in (1, 2, 3)]
    cases += [(codes.mseq(7), False, lock_count, 150 + lock_count) for lock_count in (1, 2)]
    for code, memory, lock_count, phase in cases:
        where = f"N = {len(code)}, LOCK_COUNT {lock_count}"
        settings = model.AcqSettings(segments=4, lock_count=lock_count, loss_count=3)
        count = samples_for_dwells(model.allowed_dwells(len(code), settings) + lock_count, settings)
        real, imag = code_signal(code, count, phase, 80, 8, np.random.default_rng(phase), 1e-4)
        expected = model.acquire((real, imag), code, settings)
        assert expected.locked, f"{where}: stimulus did not lock the model"

        bench.configure(code, settings, memory=memory)
        bench.clear_records()
        bench.enable = 1
        seen = watch_status(bench)
        bench.queue_run(real, imag)
        await bench.run_beats()
        compare_result(bench, expected, len(code))
        assert bench.lock_rises, f"{where}: no lock"
        decided = [dwell.cycle for dwell in bench.dwells][-1]
        assert bench.lock_rises[0] - decided > 3, (
            f"{where}: stimulus problem, lock rose {bench.lock_rises[0] - decided} cycles after its "
            "dwell, too soon to show a gap")

        # Three prompts far under the bit threshold lose the lock
        threshold = settings.bit * expected.noise * len(code) // (
            model.SEGMENT_CHIPS * settings.segments_used << 16)
        await bench.send_prompts([threshold // 4] * 3, spacing=24)
        assert bench.lock_falls, f"{where}: lock not lost"
        check_one_event(seen, expected, where)
        del bench.observe

        bench.enable = 0
        for _ in range(8):
            await bench.step(beat=False)

"""Testbench driver of tbs_acquisition: beats, a slot-0 code stream, prompts and a dwell monitor."""

import math
import random

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import acquisition_fields as fields
from tbs_model import acquisition as model

CLOCK_PERIOD_NS = 2.778
MODE_TRACKING = 1
CHIP_CODES = {1: 0b01, -1: 0b11, 0: 0b00}
LFSR_LATENCY = 1
MEMORY_LATENCY_MAX = 12


def code_signal(code, count, phase, amplitude, sigma=0.0, rng=None, carrier=0.0, start=0):
    """Chip samples x[n] of a code whose chip 0 begins at every n = phase mod 2N.

    Returns integer rails clamped to the chip range, as a (real, imag) pair of arrays.
    """
    code = np.asarray(code, dtype=np.int64)
    n = np.arange(start, start + count)
    chips = code[((n - phase) // 2) % code.size]
    values = amplitude * chips * np.exp(2j * np.pi * carrier * n)
    if sigma:
        rng = rng or np.random.default_rng(1)
        noise = rng.normal(size=count) + 1j * rng.normal(size=count)
        values = values + sigma * noise / math.sqrt(2)
    real = np.clip(np.rint(values.real), -model.CHIP_MAX, model.CHIP_MAX).astype(np.int64)
    imag = np.clip(np.rint(values.imag), -model.CHIP_MAX, model.CHIP_MAX).astype(np.int64)
    return real, imag


def samples_for_dwells(dwells, settings):
    """Sample count that holds every sample of the first `dwells` dwells, in whole beats."""
    last = model.dwell_last_sample(dwells - 1, settings)
    return 4 * (last // 4 + 1)


class CodeStream:
    """Slot 0's chips as the code generator's acquisition engine gives them.

    A restart seen in cycle c makes the new run's chips valid from cycle c + latency, where an
    LFSR slot has latency 1 and a memory slot a random latency up to 12. A memory slot also
    drops valid for single cycles now and then, as a shared read port may.
    """

    def __init__(self, code, memory, rng):
        self.code = [int(chip) for chip in code]
        self.memory = memory
        self.rng = rng
        self.position = 0
        self.valid_from = None
        self.cycle = 0
        self.dropped_last = False
        self.valid = False

    def drive(self, dut):
        valid = self.valid_from is not None and self.cycle >= self.valid_from
        if valid and self.memory and not self.dropped_last and self.rng.random() < 0.08:
            valid = False
            self.dropped_last = True
        else:
            self.dropped_last = False
        self.valid = valid
        length = len(self.code)
        word = 0
        for lane in range(3):
            chip = self.code[(self.position + lane) % length] if valid else 0
            word |= CHIP_CODES[chip] << (2 * lane)
        dut.codegen_acquisition_chip.value = word
        dut.codegen_acquisition_valid.value = int(valid)

    def settle(self, take, restart, slot):
        assert 0 <= take <= 3, f"take {take} out of range"
        assert self.valid or take == 0, "chips taken while the code stream is not valid"
        self.position = (self.position + take) % len(self.code)
        if restart:
            assert slot == 0, "acquisition must restart slot 0"
            latency = self.rng.randint(2, MEMORY_LATENCY_MAX) if self.memory else LFSR_LATENCY
            self.position = 0
            self.valid_from = self.cycle + latency
        self.cycle += 1


class DwellRecord:
    def __init__(self, cycle, kind, first, energy, mean, noise, detect_any, detect_held, winner,
                 held):
        self.cycle = cycle
        self.kind = kind
        self.first = first
        self.energy = energy
        self.mean = mean
        self.noise_before = noise
        self.detect_any = detect_any
        self.detect_held = detect_held
        self.winner = winner
        self.held = held
        self.run_count = None
        self.state_after = None

    @property
    def detected_lane(self):
        if self.first:
            return None
        if self.kind == "search":
            return self.winner if self.detect_any else None
        return self.held if self.detect_held else None


class AcquisitionBench:
    """Steps the design one cycle at a time from the falling edge.

    Inputs for the edge that ends a cycle are driven at the falling edge before it, and every
    output of that cycle is read in the read-only phase just after, so combinational outputs
    such as take are seen exactly as the design samples them.
    """

    def __init__(self, dut, seed=1, watchdog_cycles=400_000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.watchdog_cycles = watchdog_cycles
        self.cycle = 0
        self.stream = None
        self.enable = 0
        self.beats = []
        self.prompts = []
        self.run_start_pending = False
        self.invalid_probability = 0.0
        self.writes = {}
        self.release_reset = False
        self.last_lock = 0
        self.clear_records()

    def clear_records(self):
        self.dwells = []
        self.aligns = []
        self.lock_rises = []
        self.lock_falls = []
        self.prompt_cycles = []
        self.pending_after = []
        self.decisions = []  # (cycle, tag, miss) of every period decision sent to control
        self.free_decisions = []  # (cycle, run period low, miss) of tested periods in no capture
        self.decision_periods = []  # run period of each decision
        self.decision_counts = []  # ACQ_STATUS run count in the cycle of each decision
        self.verdicts = []  # (cycle, run period, miss) of every verdict sent to the loops

    async def start(self):
        Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)
        self.dut.control_acquisition_enable.value = 0
        self.dut.ingress_derotator_beat.value = 0
        self.dut.tracking_acquisition_prompt.value = 0
        self.dut.codegen_acquisition_chip.value = 0
        self.dut.codegen_acquisition_valid.value = 0
        self.dut.control_run_cfg.value = 0
        self.dut.control_loop_cfg.value = 0
        self.dut.control_capture_cfg.value = 0
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        await self.reset()

    async def reset(self, cycles=3):
        """Hold reset for some cycles; the next step drives the first cycle after it."""
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.dut.rst_n.value = 0
            self.dut.ingress_derotator_beat.value = 0
            self.dut.codegen_acquisition_valid.value = 0
            await ReadOnly()
            assert int(self.dut.acquisition_codegen_restart.value) == 0, "restart during reset"
            assert int(self.dut.acquisition_codegen_take.value) == 0, "take during reset"
            assert int(self.dut.acquisition_control_lock.value) == 0, "lock during reset"
            assert int(self.dut.acquisition_resampler_align.value) >> 11 == 0, "align during reset"
        self.release_reset = True
        self.last_lock = 0
        if self.stream is not None:
            self.stream.valid_from = None

    def configure(self, code, settings, memory=False, mode=MODE_TRACKING):
        self.settings = settings
        self.stream = CodeStream(code, memory, self.rng)
        run = fields.pack(fields.RUN_CFG, {"mode": mode, "code_length": len(code)})
        loop = fields.pack(fields.LOOP_CFG, {"acq": {
            "segments": settings.segments, "detect_factor": settings.detect,
            "bit_factor": settings.bit, "lock_count": settings.lock_count,
            "loss_count": settings.loss_count, "noise_shift": settings.noise_shift}})
        self.writes["control_run_cfg"] = run
        self.writes["control_loop_cfg"] = loop

    def set_pattern(self, enable, burst_periods, code_length):
        """Commit or clear a scrambler pattern; the commit derives P_S x N."""
        self.writes["control_capture_cfg"] = fields.pack(fields.CAPTURE_CFG, {"scramble": {
            "enable": enable, "burst_periods": burst_periods,
            "burst_chips": burst_periods * code_length}})

    def queue_run(self, real, imag):
        """Queue the beats of one run; the first carries run_start."""
        assert len(real) % 4 == 0
        for beat in range(len(real) // 4):
            samples = [(int(real[4 * beat + lane]), int(imag[4 * beat + lane]))
                       for lane in range(4)]
            self.beats.append((beat == 0, samples))

    def beat_word(self):
        if not self.beats or self.rng.random() < self.invalid_probability:
            return 0
        start, samples = self.beats.pop(0)
        values = {"valid": 1, "run_start": int(start), "time_stamp": self.cycle}
        for lane, (i, q) in enumerate(samples):
            values[f"s{lane}"] = {"i": i, "q": q}
        return fields.pack(fields.SAMPLE_BEAT, values)

    async def step(self, beat=True, prompt=None, capture=None, run_period=0):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        assert self.cycle < self.watchdog_cycles, "watchdog: cycle budget exceeded"
        dut = self.dut
        if self.release_reset:
            dut.rst_n.value = 1
            self.release_reset = False
        for name, value in self.writes.items():
            getattr(dut, name).value = value
        self.writes = {}
        dut.control_acquisition_enable.value = self.enable
        dut.ingress_derotator_beat.value = self.beat_word() if beat else 0
        if prompt is None:
            dut.tracking_acquisition_prompt.value = 0
        else:
            mark = {"valid": 1, "tag": capture} if capture is not None else {}
            dut.tracking_acquisition_prompt.value = fields.pack(
                fields.PROMPT, {"valid": 1, "power": prompt, "run_period_low": run_period & 0xFF,
                                "capture": mark})
            self.prompt_cycles.append(self.cycle)
        if self.stream is not None:
            self.stream.drive(dut)
        await ReadOnly()
        self.observe()

    def observe(self):
        dut = self.dut
        restart = int(dut.acquisition_codegen_restart.value)
        take = int(dut.acquisition_codegen_take.value)
        if self.stream is not None:
            self.stream.settle(take, restart, int(dut.acquisition_codegen_slot.value))

        for record in self.pending_after:
            record.run_count = int(dut.count_q.value)
            record.state_after = int(dut.state_q.value)
        self.pending_after = []

        if int(dut.decide.value):
            state = int(dut.state_q.value)
            assert state in (model.STATE_SEARCH, model.STATE_VERIFY), f"decision in state {state}"
            energy = [int(dut.u_energy.energy_q[lane].value) for lane in range(model.LANES)]
            record = DwellRecord(
                cycle=self.cycle, kind="search" if state == model.STATE_SEARCH else "verify",
                first=int(dut.first_dwell_q.value), energy=energy,
                mean=int(dut.dwell_mean.value), noise=int(dut.noise_q.value),
                detect_any=int(dut.energy_detect_any.value),
                detect_held=int(dut.energy_detect_held.value),
                winner=int(dut.energy_winner.value), held=int(dut.held_lane_q.value))
            self.dwells.append(record)
            self.pending_after.append(record)

        align = fields.unpack(fields.ALIGN, int(dut.acquisition_resampler_align.value))
        lock = int(dut.acquisition_control_lock.value)
        if align["valid"]:
            self.aligns.append((self.cycle, align["half_sample"], align["bin_delta"]))
            assert lock == 1 and self.last_lock == 0, "align outside the rise of lock"
        if lock and not self.last_lock:
            self.lock_rises.append(self.cycle)
            assert align["valid"], "lock rose without an alignment"
        if self.last_lock and not lock:
            self.lock_falls.append(self.cycle)
        self.last_lock = lock
        period = fields.unpack(fields.PERIOD_DECISION, int(dut.acquisition_control_period.value))
        if period["valid"] and not period["in_capture"]:
            self.free_decisions.append((self.cycle, period["run_period_low"], period["miss"]))
        if period["valid"] and period["in_capture"]:
            self.decisions.append((self.cycle, period["tag"], period["miss"]))
            self.decision_periods.append(period["run_period_low"])
            self.decision_counts.append(self.status()["run_count"])
        if int(dut.acquisition_tracking_verdict_valid.value):
            self.verdicts.append((self.cycle, int(dut.acquisition_tracking_verdict_period.value),
                                  int(dut.acquisition_tracking_verdict_miss.value)))

    def status(self):
        return fields.unpack(fields.STATUS, int(self.dut.acquisition_control_status.value))

    async def run_beats(self, idle_after=48):
        """Drive every queued beat, then idle cycles with no beat."""
        while self.beats:
            await self.step()
        for _ in range(idle_after):
            await self.step(beat=False)

    async def send_prompts(self, powers, spacing, captures=None, first_period=0):
        """One prompt every `spacing` cycles, with idle beats in between. captures gives each
        prompt the tag of the capture that holds its period's last chip, or None for none, and
        prompt k carries run period first_period + k."""
        captures = captures or [None] * len(powers)
        for index, (power, capture) in enumerate(zip(powers, captures)):
            await self.step(beat=False, prompt=int(power), capture=capture,
                            run_period=first_period + index)
            for _ in range(spacing - 1):
                await self.step(beat=False)
        for _ in range(16):
            await self.step(beat=False)


def compare_dwells(bench, expected):
    """Every dwell the design decided against the model's dwells of the same run."""
    seen = bench.dwells
    log = bench.dut._log
    assert len(seen) == len(expected.dwells), (
        f"{len(seen)} dwells decided, model has {len(expected.dwells)}")
    for record, dwell in zip(seen, expected.dwells):
        where = f"dwell {dwell.index}"
        assert record.first == (dwell.index == 0), f"{where}: first-dwell flag"
        assert record.kind == dwell.kind, f"{where}: kind {record.kind}, model {dwell.kind}"
        assert record.energy == dwell.energy, (
            f"{where}: energies differ at lanes "
            f"{[h for h in range(model.LANES) if record.energy[h] != dwell.energy[h]]}")
        assert record.mean == dwell.mean, f"{where}: mean {record.mean}, model {dwell.mean}"
        if dwell.noise_before is not None:
            assert record.noise_before == dwell.noise_before, (
                f"{where}: noise {record.noise_before}, model {dwell.noise_before}")
        assert record.detected_lane == dwell.detected_lane, (
            f"{where}: detected lane {record.detected_lane}, model {dwell.detected_lane}")
        if record.run_count is not None and record.state_after != model.STATE_LOCKED:
            assert record.run_count == dwell.run_count, (
                f"{where}: run count {record.run_count}, model {dwell.run_count}")
    log.info("%d dwells match the model%s", len(seen),
             f", lock at dwell {expected.lock_dwell} phase {expected.phase}" if expected.locked
             else ", no lock")


def compare_result(bench, expected, code_length, misses=0):
    """Lock, alignment and status after a run against the model's result."""
    compare_dwells(bench, expected)
    status = bench.status()
    detections = sum(1 for dwell in expected.dwells if dwell.detected_lane is not None)
    assert status["dwells"] == len(expected.dwells), f"ACQ_DWELLS {status['dwells']}"
    assert status["detections"] == detections, (
        f"dwells that detected {status['detections']}, model {detections}")
    assert status["noise"] == expected.noise_register, (
        f"ACQ_NOISE {status['noise']:#x}, model {expected.noise_register:#x}")
    if misses is not None:
        assert status["misses"] == misses, f"missed periods {status['misses']}, expected {misses}"
    if expected.locked:
        assert len(bench.lock_rises) == 1, f"lock rose {len(bench.lock_rises)} times"
        assert len(bench.aligns) == 1, f"{len(bench.aligns)} alignments"
        assert status["phase"] == expected.phase, (
            f"ACQ_PHASE {status['phase']}, model {expected.phase}")
        half, delta = model.alignment(expected.phase, code_length)
        _, seen_half, seen_delta = bench.aligns[0]
        assert (seen_half, seen_delta) == (half, delta), (
            f"alignment {(seen_half, seen_delta)}, model {(half, delta)}")
    else:
        assert not bench.lock_rises and not bench.aligns, "lock without a model lock"
        assert status["state"] == expected.state, (
            f"ACQ_STATUS state {status['state']}, model {expected.state}")
        assert status["run_count"] == expected.run_count, (
            f"ACQ_STATUS run count {status['run_count']}, model {expected.run_count}")

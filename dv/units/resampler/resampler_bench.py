"""Testbench driver of tbs_resampler: drives beats and control, records every cycle."""

import json
import os

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import resampler_fields as fields
from resampler_reference import Reference, Scoreboard, load_farrow_table

CLOCK_PERIOD_NS = 2.778
STEP_TWO = 2 << 32


def parameters():
    return {key: int(value) for key, value in json.loads(os.environ.get("TBS_PARAMETERS", "{}")).items()}


class Segment:
    """Everything driven and seen between two resets."""

    def __init__(self):
        self.cycles = []
        self.outputs = []
        self.events = {name: [] for name in ("start", "end", "dropped", "aborted", "slip", "gap",
                                             "clip")}
        self.live = []
        self.pairs = []
        self.live_starts = []
        self.keystream = []
        self.next_kind = []
        self.periods_at = {}
        self.aborts = []
        self.end_requests = []
        self.occupancy = []
        self.tracking = []


class ResamplerBench:
    """Drives one beat and the control inputs each cycle, at the falling edge.

    Outputs are read at the same falling edge, so an event read in cycle c is seen by the
    design's control neighbour in cycle c, and inputs driven in cycle c are sampled at the
    edge that ends it.
    """

    def __init__(self, dut, watchdog_cycles):
        self.dut = dut
        self.watchdog_cycles = watchdog_cycles
        self.cycle = 0
        self.table = load_farrow_table()
        self.segments = []
        self.config = dict(mode=0, code_length=31, timing_step=STEP_TWO, timing_phase=0,
                           bin_offset=0, periods=1, scramble={})
        self.scramble_next = {}
        self.scramble_load = 0
        self.watch_pattern = False
        self.enable = 0
        # Control holds the run open from a run start until enable falls or an abort, unless a
        # test drives run_open itself with follow_runs cleared. Control closes a run before it
        # begins the next, so a run start in an open run closes it for that cycle.
        self.run_open = 0
        self.reopen = False
        self.enable_before = 0
        self.follow_runs = True
        self.has_run_open = hasattr(dut, "control_resampler_run_open")
        self.run_started = []
        self.tag = 0
        self.tag_valid = 1
        self.tag_follow = True
        self.end_request = 0
        self.abort = 0
        self.update = None
        self.align = None
        self.align_driven = False
        self.watch_occupancy = False
        self.driven = None
        self.first_after_reset = False

    async def start(self):
        Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)
        self.drive_idle()
        self.drive_config()
        await Timer(1, unit="ns")
        await self.reset()

    def drive_idle(self):
        self.dut.derotator_resampler_beat.value = 0
        self.dut.control_resampler_capture_enable.value = 0
        if self.has_run_open:
            self.dut.control_resampler_run_open.value = 0
        self.dut.control_resampler_end_request.value = 0
        self.dut.control_resampler_abort.value = 0
        self.dut.control_resampler_tag.value = 0
        self.dut.control_resampler_tag_valid.value = 0
        self.dut.tracking_resampler_rate.value = 0
        self.dut.tracking_resampler_phase.value = 0
        self.dut.tracking_resampler_update.value = 0
        self.dut.acquisition_resampler_align.value = 0
        self.dut.control_time.value = 0
        self.dut.control_scramble_next.value = 0
        self.dut.control_scramble_load.value = 0

    def drive_config(self):
        run = fields.pack(fields.RUN_CFG, {
            "mode": self.config["mode"], "code_length": self.config["code_length"],
            "timing_step": self.config["timing_step"], "timing_phase": self.config["timing_phase"]})
        capture = fields.pack(fields.CAPTURE_CFG, {
            "mode": self.config["mode"], "code_length": self.config["code_length"],
            "periods": self.config["periods"], "bin_offset": self.config["bin_offset"],
            "scramble": self.config["scramble"]})
        self.dut.control_run_cfg.value = run
        self.dut.control_capture_cfg.value = capture

    async def reset(self, cycles=3):
        """Reset with the sample port still driven by the caller's last values."""
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.check_idle_in_reset()
        # The next step drives the first cycle after reset, with no edge in between
        self.dut.rst_n.value = 1
        self.driven = None
        self.first_after_reset = True
        self.segments.append(Segment())

    def check_idle_in_reset(self):
        valid = int(self.dut.resampler_accumulator_valid.value)
        assert valid == 0, "chips offered during reset"
        assert int(self.dut.resampler_livecorr_valid.value) == 0, "live chips offered during reset"
        for name in ("start", "end", "dropped", "aborted", "slip", "gap", "clip"):
            handle = getattr(self.dut, f"resampler_control_{name}")
            assert int(handle.value) >> (len(handle) - 1) == 0, f"{name} event during reset"

    def set_config(self, **changes):
        self.config.update(changes)
        self.drive_config()

    async def step(self, beat=None):
        """One cycle: read the outputs of this cycle, then drive this cycle's inputs."""
        if self.first_after_reset:
            self.first_after_reset = False
        else:
            await FallingEdge(self.dut.clk)
        self.cycle += 1
        assert self.cycle < self.watchdog_cycles, "watchdog: cycle budget exceeded"
        segment = self.segments[-1]
        number = len(segment.cycles)
        if number:
            # Changes made after the last step fell in that cycle and were sampled with it
            segment.cycles[-1]["config"] = dict(self.config)
            segment.periods_at[number - 1] = self.config["periods"]
        self.read_outputs(segment, number)

        if beat is None:
            self.dut.derotator_resampler_beat.value = 0
        else:
            samples = beat["samples"]
            self.dut.derotator_resampler_beat.value = fields.pack(fields.SAMPLE_BEAT, {
                "valid": 1, "run_start": int(beat["run_start"]),
                "time_stamp": beat["time_stamp"], "clip_count": beat["clip_count"],
                "s0": {"i": samples[0][0], "q": samples[0][1]},
                "s1": {"i": samples[1][0], "q": samples[1][1]},
                "s2": {"i": samples[2][0], "q": samples[2][1]},
                "s3": {"i": samples[3][0], "q": samples[3][1]}})
        self.dut.control_scramble_next.value = fields.pack(fields.SCRAMBLE_CFG, self.scramble_next)
        self.dut.control_scramble_load.value = self.scramble_load
        self.scramble_load = 0
        if self.follow_runs:
            if self.reopen:
                self.run_open = 1
                self.reopen = False
            if self.abort or (self.enable_before and not self.enable):
                self.run_open = 0
            if beat is not None and beat["run_start"]:
                self.reopen = bool(self.run_open)
                self.run_open = int(not self.run_open)
        self.enable_before = self.enable
        controls = (self.enable, self.tag, self.tag_valid, self.end_request, self.abort,
                    self.update is not None, self.run_open)
        if controls != self.driven:
            self.dut.control_resampler_capture_enable.value = self.enable
            if self.has_run_open:
                self.dut.control_resampler_run_open.value = self.run_open
            self.dut.control_resampler_tag.value = self.tag
            self.dut.control_resampler_tag_valid.value = self.tag_valid
            self.dut.control_resampler_end_request.value = self.end_request
            self.dut.control_resampler_abort.value = self.abort
            self.dut.tracking_resampler_update.value = int(self.update is not None)
            self.driven = controls
        if self.update is not None:
            self.dut.tracking_resampler_rate.value = self.update["rate"] & 0xFFFFFFFF
            self.dut.tracking_resampler_phase.value = self.update["phase"] & 0xFFFFFFFF
        align = None
        if self.align is not None:
            align = (self.align["half_sample"], self.align["bin_delta"])
            self.dut.acquisition_resampler_align.value = fields.pack(
                fields.ALIGN, {"valid": 1, "half_sample": align[0], "bin_delta": align[1]})
            self.align_driven = True
        elif self.align_driven:
            self.dut.acquisition_resampler_align.value = 0
            self.align_driven = False
        segment.cycles.append({"beat": beat, "update": self.update, "align": align,
                               "config": dict(self.config), "enable": self.enable,
                               "tag_valid": self.tag_valid, "run_open": self.run_open})
        segment.periods_at[number] = self.config["periods"]
        if self.abort:
            segment.aborts.append(number)
        if self.end_request:
            segment.end_requests.append(number)
        self.update = None
        self.align = None
        self.end_request = 0
        self.abort = 0

    def read_outputs(self, segment, number):
        size = fields.width(fields.CHIP)
        valid = int(self.dut.resampler_accumulator_valid.value)
        live = int(self.dut.resampler_livecorr_valid.value)
        if valid or live:
            # A chip that is not valid may hold its last value, possibly unknown
            bits = str(self.dut.resampler_accumulator_chip.value)
            pair = [bits[size:], bits[:size]]
            if valid:
                segment.outputs.append((number, [fields.unpack(fields.CHIP, int(pair[lane], 2))
                                                 for lane in (0, 1) if valid >> lane & 1]))
            if live:
                segment.live.append((number, [fields.unpack(fields.CHIP, int(pair[lane], 2))
                                              for lane in (0, 1) if live >> lane & 1], live))
            for lane in (0, 1):
                if (valid | live) >> lane & 1:
                    segment.pairs.append((number, fields.unpack(fields.CHIP, int(pair[lane], 2)),
                                          "live" if live >> lane & 1 else "accumulator"))
        layouts = {"start": fields.START, "end": fields.END, "dropped": fields.MARK,
                   "aborted": fields.MARK, "slip": fields.SLIP, "gap": fields.MARK,
                   "clip": fields.CLIP}
        for name, layout in layouts.items():
            raw = int(getattr(self.dut, f"resampler_control_{name}").value)
            if raw >> (fields.width(layout) - 1):
                event = fields.unpack(layout, raw)
                segment.events[name].append((number, event))
                if name == "start" and self.tag_follow:
                    self.tag = (self.tag + 1) % 8
        if self.has_run_open:
            started = self.dut.resampler_control_run_started.value
            assert started.is_resolvable, f"run-start report is {started}"
            if int(started):
                self.run_started.append(self.cycle)
        raw = int(self.dut.resampler_livecorr_start.value)
        if raw >> (fields.width(fields.SCRAMBLED_START) - 1):
            segment.live_starts.append((number, fields.unpack(fields.SCRAMBLED_START, raw)))
        if self.watch_pattern:
            segment.keystream.append(fields.unpack(
                fields.KEYSTREAM_NEXT, int(self.dut.resampler_keystream_next.value)))
            segment.next_kind.append(int(self.dut.resampler_control_next_kind.value))
        self.read_tracking(segment, number)
        if self.watch_occupancy:
            segment.occupancy.append(int(self.dut.u_elastic.count_q.value))

    def read_tracking(self, segment, number):
        """Valid lanes of the tracking copy, lane 0 first. Invalid lanes may hold unknowns."""
        bits = str(self.dut.resampler_tracking_chip.value)
        size = fields.width(fields.TRACK_CHIP)
        chips = []
        for lane in range(3):
            lane_bits = bits[len(bits) - (lane + 1) * size:len(bits) - lane * size]
            if lane_bits[0] == "1":
                chips.append(fields.unpack(fields.TRACK_CHIP, int(lane_bits, 2)))
            else:
                assert lane_bits[0] == "0", f"tracking lane {lane} valid is {lane_bits[0]}"
        if chips:
            segment.tracking.append((number, chips))

    def reference(self, segment=None):
        segment = segment or self.segments[-1]
        return Reference(self.table, segment.cycles)

    def scoreboard(self, segment=None):
        segment = segment or self.segments[-1]
        return Scoreboard(self.reference(segment), segment.outputs, segment.events,
                          segment.periods_at, segment.aborts, segment.end_requests)


class BeatSource:
    """Beats with random samples and a timestamp of 128 counts a cycle."""

    def __init__(self, rng, full_scale=False, clip_rate=0.0):
        self.rng = rng
        self.full_scale = full_scale
        self.clip_rate = clip_rate

    def beat(self, cycle, run_start=False):
        limit = 511 if self.full_scale else 300
        samples = []
        for _ in range(4):
            if self.full_scale and self.rng.random() < 0.1:
                samples.append((self.rng.choice((-511, 511)), self.rng.choice((-511, 511))))
            else:
                samples.append((self.rng.randint(-limit, limit), self.rng.randint(-limit, limit)))
        clip = 0
        if self.rng.random() < self.clip_rate:
            # Now and then the chain's count is at its maximum, so our clamps saturate it
            clip = 31 if self.rng.random() < 0.05 else self.rng.randint(1, 6)
        return {"run_start": run_start, "time_stamp": 128 * cycle + 1000, "clip_count": clip,
                "samples": samples}

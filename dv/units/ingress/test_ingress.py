"""Tests of tbs_ingress against a Python model written from the specification.

The testbench drives control_time as control's timestamp counter does, 0 in the first cycle
after reset and 128 more every cycle, except where a test makes it jump. A beat carries the
control_time of the cycle its samples were at the port and leaves exactly LATENCY cycles later.
"""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from front_bench import TYPES, beat_value, reset, signed, start_clock, value
from tbs_model.frontend import ingress as model_ingress

LATENCY = 2
CHIP_MAX = 511
ADC_MIN = -128
ADC_MAX = 127
TIME_STEP = 128
TIME_MASK = (1 << 64) - 1


def clamp(value):
    return max(-CHIP_MAX, min(CHIP_MAX, value))


def ingress_clip(sample, raw):
    """Clip count of one rail at the ingress, as the specification's Clip counting puts it: the
    value counts once when it is -128 or +127 at the converter or when the ingress clamp changes
    it. raw is 4 * sample - dc before the clamp, which changes it exactly when it lies outside
    -511..+511."""
    at_converter_limit = sample in (ADC_MIN, ADC_MAX)
    clamp_changes = not -CHIP_MAX <= raw <= CHIP_MAX
    return 1 if at_converter_limit or clamp_changes else 0


def rail_values(data):
    """(I, Q) of the four samples of a 64-bit port word."""
    samples = []
    for lane in range(4):
        word = (data >> (16 * lane)) & 0xFFFF
        samples.append((signed(word & 0xFF, 8), signed(word >> 8, 8)))
    return samples


class IngressModel:
    """The ingress as the specification describes it, with the pipeline timing of this design.

    Inputs and the run configuration are recorded per cycle, and every output of cycle t is
    computed from them when it is checked:
    * the samples of cycle c leave in cycle c + 2 and use the configuration of cycle c + 1;
    * the loop estimate they use holds the updates of cycles up to c - 3, and the update of
      cycle c uses the shift of cycle c + 1;
    * statistics see the samples of cycle c in cycle c + 3 and show a finished window a cycle
      later; a change of the window length in cycle u restarts the window a cycle later and
      drops the samples of cycle u - 2;
    * the clip total holds the beats up to cycle t - 1 and the reported DC value is the one in
      use a cycle earlier.
    """

    def __init__(self):
        self.configs = []
        self.inputs = []
        self.acc_after = []  # loop accumulators after the update of each cycle
        self.pending = [False]  # run start pending at the start of each cycle
        self.times = []  # control_time driven in each cycle
        self.window = {"power": 0, "peak": 0, "count": 0, "log2": 0}
        self.window_cycle = 0  # next statistics cycle to evaluate
        self.snapshot = (0, 0)
        self.clip_total = 0
        self.clip_cycle = 0  # next output cycle to add into the clip total

    @property
    def cycle(self):
        return len(self.inputs)

    def record_config(self, config):
        self.configs.append(dict(config))

    def record_inputs(self, valid, data, run_start, measure, time):
        cycle = len(self.inputs)
        self.times.append(time)
        self.inputs.append((valid, data, run_start, measure))
        self.pending.append(run_start or (self.pending[cycle] and not valid))

    def _accumulator(self, cycle):
        """Loop accumulators after the update of a cycle. The shift is taken with the cycle's sums,
        a cycle after its samples, so the update uses the configuration of cycle + 1."""
        if cycle < 0:
            return [0, 0]
        while len(self.acc_after) <= cycle:
            index = len(self.acc_after)
            acc = list(self._accumulator(index - 1))
            valid, data, _, measure = self.inputs[index]
            if valid and measure:
                samples = rail_values(data)
                shift = self.configs[index + 1]["dc_shift"]
                for rail in range(2):
                    total = sum(4 * rails[rail] for rails in samples)
                    acc[rail] += ((total << 10) - acc[rail]) >> shift
            self.acc_after.append(acc)
        return self.acc_after[cycle]

    def estimate(self, cycle):
        """Loop estimate used for the samples of a cycle."""
        return [(value + 2048) >> 12 for value in self._accumulator(cycle - 3)]

    def beat(self, cycle):
        """Expected beat from the samples of a cycle, or None when they were not valid."""
        valid, data, _, _ = self.inputs[cycle]
        if not valid:
            return None
        config = self.configs[cycle + 1]
        if config["mode"] == 1:
            dc = self.estimate(cycle)
        else:
            dc = [config["dc_offset_i"], config["dc_offset_q"]]
        chips = []
        clipped = 0
        for rails in rail_values(data):
            out = []
            for rail, sample in enumerate(rails):
                raw = 4 * sample - dc[rail]
                out.append(clamp(raw))
                clipped += ingress_clip(sample, raw)
            chips.append({"i": out[0], "q": out[1]})
        return {"run_start": int(self.pending[cycle]), "time_stamp": self.times[cycle],
                "clip_count": clipped, "sample": chips}

    def _advance_statistics(self, until):
        """Evaluate the statistics stage for every cycle below until."""
        window = self.window
        while self.window_cycle < until:
            cycle = self.window_cycle
            log2 = self.configs[cycle - 1]["stat_log2_window"] if cycle else 0
            if log2 != window["log2"]:
                window.update(power=0, peak=0, count=0, log2=log2)
            elif cycle >= 3 and self.inputs[cycle - 3][0]:
                samples = rail_values(self.inputs[cycle - 3][1])
                window["power"] = min(window["power"] + sum(i * i + q * q for i, q in samples),
                                      (1 << 40) - 1)
                window["peak"] = max([window["peak"]] + [max(abs(i), abs(q)) for i, q in samples])
                window["count"] += 1
                if window["count"] == 1 << log2:
                    self.snapshot = (window["power"], window["peak"])
                    window.update(power=0, peak=0, count=0)
            self.window_cycle += 1

    def stats(self, cycle):
        self._advance_statistics(cycle)
        while self.clip_cycle < cycle:
            if self.clip_cycle >= LATENCY:
                beat = self.beat(self.clip_cycle - LATENCY)
                if beat is not None:
                    self.clip_total = min(self.clip_total + beat["clip_count"], (1 << 32) - 1)
            self.clip_cycle += 1
        if cycle == 0:
            dc = [0, 0]
        elif self.configs[cycle - 1]["mode"] == 1:
            dc = self.estimate(cycle - 2)
        else:
            dc = [self.configs[cycle - 1]["dc_offset_i"], self.configs[cycle - 1]["dc_offset_q"]]
        return {"power": self.snapshot[0], "peak": self.snapshot[1], "clip_total": self.clip_total,
                "dc_i": dc[0], "dc_q": dc[1]}


def default_config(**changes):
    config = {
        "mode": 0, "code_length": 255, "dc_shift": 8, "dc_offset_i": 0, "dc_offset_q": 0,
        "stat_log2_window": 3,
    }
    config.update(changes)
    return config


class IngressBench:
    def __init__(self, dut, seed, config):
        self.dut = dut
        self.rng = random.Random(seed)
        self.config = config
        self.model = None
        self.beats_seen = 0
        self.run_starts_seen = 0
        self.clips_seen = 0
        self.snapshots_seen = 0
        self.last_power = 0
        self.next_time = 0
        self.stamps_seen = set()

    def apply_config(self):
        self.dut.control_run_cfg.value = TYPES.pack("run_cfg_t", self.config)

    async def start(self):
        self.dut.adc_valid.value = 0
        self.dut.adc_data.value = 0
        self.dut.control_ingress_run_start.value = 0
        self.dut.control_ingress_dc_measure.value = 0
        self.dut.control_time.value = 0
        self.apply_config()
        await start_clock(self.dut)
        await self.reset()

    async def reset(self):
        # Control's counter is reset with the block and reads 0 until the first cycle after reset
        self.dut.control_time.value = 0
        await reset(self.dut)
        self.model = IngressModel()
        self.next_time = 0

    def check_outputs(self):
        model = self.model
        cycle = model.cycle
        beat = beat_value(self.dut.ingress_derotator_beat)
        expected = model.beat(cycle - LATENCY) if cycle >= LATENCY else None
        assert beat["valid"] == int(expected is not None), (
            f"cycle {cycle}: valid {beat['valid']}, model expects {int(expected is not None)}")
        if expected is not None:
            for name in ("run_start", "time_stamp", "clip_count"):
                assert beat[name] == expected[name], (
                    f"cycle {cycle}: {name} {beat[name]}, expected {expected[name]}")
            assert beat["sample"] == expected["sample"], (
                f"cycle {cycle}: samples {beat['sample']}, expected {expected['sample']}")
            self.beats_seen += 1
            self.stamps_seen.add(beat["time_stamp"])
            self.run_starts_seen += beat["run_start"]
            self.clips_seen += beat["clip_count"]
        stats = TYPES.unpack("ingress_stats_t", value(self.dut.ingress_control_stats))
        expected_stats = model.stats(cycle)
        assert stats == expected_stats, f"cycle {cycle}: stats {stats}, expected {expected_stats}"
        if stats["power"] != self.last_power:
            self.snapshots_seen += 1
            self.last_power = stats["power"]

    async def cycle(self, valid, data, run_start=False, measure=False, time=None):
        """Check this cycle's outputs, then drive the port for one cycle. control_time counts on
        from the previous cycle unless time gives it a new value."""
        self.model.record_config(self.config)
        self.check_outputs()
        if time is not None:
            self.next_time = time & TIME_MASK
        self.dut.adc_valid.value = int(valid)
        self.dut.adc_data.value = data
        self.dut.control_ingress_run_start.value = int(run_start)
        self.dut.control_ingress_dc_measure.value = int(measure)
        self.dut.control_time.value = self.next_time
        self.model.record_inputs(valid, data, run_start, measure, self.next_time)
        self.next_time = (self.next_time + TIME_STEP) & TIME_MASK
        await FallingEdge(self.dut.clk)

    async def change_config(self, **changes):
        """Change the run configuration from the next cycle on, as a commit would."""
        self.config.update(changes)
        self.apply_config()

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle(False, self.rng.getrandbits(64))

    def random_word(self, full_scale=False):
        if full_scale:
            rails = [self.rng.choice([-128, 127, -127, 126, self.rng.randint(-128, 127)])
                     for _ in range(8)]
        else:
            rails = [self.rng.randint(-128, 127) for _ in range(8)]
        return pack_rails(rails)


def pack_rails(rails):
    """Port word of eight rail values, I and Q of sample 0 first."""
    word = 0
    for index, rail in enumerate(rails):
        word |= (rail & 0xFF) << (8 * index)
    return word


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_shared_reference_random(dut):
    """Random samples and offsets in shared-reference mode, bit for bit, with gaps and starts."""
    bench = IngressBench(dut, 11, default_config(dc_offset_i=37, dc_offset_q=-150))
    await bench.start()
    for segment in range(6):
        offsets = [bench.rng.randint(-2048, 2047) for _ in range(2)]
        if segment % 2:
            offsets = [bench.rng.randint(-300, 300) for _ in range(2)]
        await bench.change_config(dc_offset_i=offsets[0], dc_offset_q=offsets[1])
        for _ in range(400):
            valid = bench.rng.random() < 0.8
            start = bench.rng.random() < 0.02
            await bench.cycle(valid, bench.random_word(), run_start=start,
                              measure=bench.rng.random() < 0.5)
    await bench.idle(LATENCY + 6)
    assert bench.beats_seen > 1500, f"only {bench.beats_seen} beats checked"
    assert bench.run_starts_seen > 5, f"only {bench.run_starts_seen} run starts checked"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_full_scale_clip_counts(dut):
    """Rail values at the converter limits and offsets that force the clamp both ways."""
    bench = IngressBench(dut, 12, default_config())
    await bench.start()
    for offsets in ((0, 0), (-2048, 2047), (2047, -2048), (-4, 5), (700, -700)):
        await bench.change_config(dc_offset_i=offsets[0], dc_offset_q=offsets[1])
        for _ in range(200):
            await bench.cycle(True, bench.random_word(full_scale=True))
    await bench.idle(LATENCY + 6)
    assert bench.clips_seen > 1000, f"only {bench.clips_seen} clipped values checked"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_clip_rule_cases(dut):
    """Each case of the clip rule on its own: a converter limit alone, the clamp alone, both at
    once (which counts once), and values next to either edge that do not count."""
    bench = IngressBench(dut, 18, default_config())
    await bench.start()
    # (rail value, DC offset), where the clamp acts when 4 * value - offset leaves -511..+511
    cases = {
        (True, False): [(-128, -100), (127, 100), (-128, -1), (127, 1)],
        (False, True): [(100, -200), (-100, 200), (126, -8), (-127, 4)],
        (True, True): [(-128, 0), (127, -4), (-128, 2047), (127, -2048)],
        (False, False): [(-127, 0), (126, 0), (126, -7), (-127, -3), (0, 0), (50, 311)],
    }
    for (at_limit, clamped), pairs in cases.items():
        for rail, offset in pairs:
            chip, changed = model_ingress(rail, offset)
            assert (rail in (ADC_MIN, ADC_MAX)) == at_limit and bool(changed) == clamped, (
                f"case ({rail}, {offset}) is not the kind it is listed as")
            assert clamp(4 * rail - offset) == chip, f"clamp differs from the model at {rail}"
            await bench.change_config(dc_offset_i=offset, dc_offset_q=offset)
            await bench.cycle(True, pack_rails([rail] * 8))
            await bench.cycle(True, pack_rails([rail, 0] * 4))
            # A gap keeps the next offset away from these beats
            await bench.cycle(False, 0)
    await bench.idle(LATENCY + 2)
    assert bench.beats_seen == 2 * sum(len(pairs) for pairs in cases.values())


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_dc_loop_tracking(dut):
    """Tracking mode: the loop learns only while measuring, holds otherwise, at several shifts."""
    bench = IngressBench(dut, 13, default_config(mode=1, dc_shift=4))
    await bench.start()
    for shift, bias in ((4, (20, -35)), (0, (-60, 7)), (9, (3, 90)), (15, (-128, 127)), (2, (0, 0))):
        await bench.change_config(dc_shift=shift)
        for phase in range(3):
            measure = phase != 1
            for _ in range(150):
                rails = [max(-128, min(127, bias[index % 2] + bench.rng.randint(-25, 25)))
                         for index in range(8)]
                await bench.cycle(bench.rng.random() < 0.9, pack_rails(rails), measure=measure)
    await bench.idle(LATENCY + 6)
    learned = bench.model.estimate(bench.model.cycle)
    assert learned != [0, 0], "the loop never moved"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_run_start_rules(dut):
    """A start marks the first valid beat from the next cycle on, never the beat of its own cycle."""
    bench = IngressBench(dut, 14, default_config())
    await bench.start()
    # Start in a valid cycle: the next valid beat carries it
    await bench.cycle(True, bench.random_word(), run_start=True)
    await bench.cycle(True, bench.random_word())
    # Start during a gap: held until valid returns
    await bench.cycle(False, 0, run_start=True)
    for _ in range(5):
        await bench.cycle(False, 0)
    await bench.cycle(True, bench.random_word())
    # Back-to-back starts mark back-to-back beats
    for _ in range(4):
        await bench.cycle(True, bench.random_word(), run_start=True)
    await bench.cycle(True, bench.random_word())
    # Start while one is pending across a gap
    await bench.cycle(False, 0, run_start=True)
    await bench.cycle(True, bench.random_word(), run_start=True)
    await bench.cycle(True, bench.random_word())
    await bench.cycle(True, bench.random_word())
    await bench.idle(LATENCY + 2)
    assert bench.run_starts_seen == 8, f"{bench.run_starts_seen} run starts, expected 8"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_statistics_windows(dut):
    """Power and peak windows of several lengths, a length change in mid-window, saturation-free."""
    bench = IngressBench(dut, 15, default_config(stat_log2_window=0))
    await bench.start()
    for window in (0, 1, 4, 2, 6, 5):
        await bench.change_config(stat_log2_window=window)
        for _ in range(300 + bench.rng.randint(0, 7)):
            await bench.cycle(bench.rng.random() < 0.7, bench.random_word())
    await bench.idle(LATENCY + 6)
    assert bench.snapshots_seen > 100, f"only {bench.snapshots_seen} snapshots checked"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_statistics_long_windows(dut):
    """Two 2^17-cycle windows, each of one constant word, so that the window count carries out of
    its low 16 bits. A window one valid cycle long or short would take a word of the other
    window, and its power would show it. The first window has gaps after its 65,535th and
    65,536th valid cycles, where the low half is all ones and where its carry is on the way, and
    the second window has none."""
    log2 = 17
    bench = IngressBench(dut, 18, default_config(stat_log2_window=log2))
    await bench.start()

    def stats():
        return TYPES.unpack("ingress_stats_t", value(dut.ingress_control_stats))

    async def drive(valid, data, cycles):
        dut.adc_valid.value = int(valid)
        dut.adc_data.value = data
        await ClockCycles(dut.clk, cycles, rising=False)

    words = [pack_rails([37, -90, 5, 127, -128, 64, -1, 100]),
             pack_rails([-17, 3, 88, -45, 12, -120, 77, 9])]
    expected = []
    for word in words:
        samples = rail_values(word)
        expected.append({"power": (1 << log2) * sum(i * i + q * q for i, q in samples),
                         "peak": max(max(abs(i), abs(q)) for i, q in samples)})
    assert expected[0]["power"] != expected[1]["power"]

    # Window 1: 2^17 valid cycles of the first word, in runs with gaps between them
    half = 1 << 16
    runs = [1000, half - 1 - 1000, 1, half - 5000, 4999]
    assert sum(runs) == (1 << log2) - 1
    for index, run in enumerate(runs):
        await drive(True, words[0], run)
        await drive(False, words[1], 1 + index)
    assert stats()["power"] == 0, "the first window ended before its 2^17th valid cycle"
    await drive(True, words[0], 1)
    await drive(False, words[1], 8)
    snapshot = stats()
    assert (snapshot["power"], snapshot["peak"]) == (expected[0]["power"], expected[0]["peak"]), (
        f"first window: power {snapshot['power']}, peak {snapshot['peak']}, expected {expected[0]}")

    # Window 2: 2^17 valid cycles of the second word without a gap
    await drive(True, words[1], (1 << log2) - 1)
    await drive(False, words[0], 8)
    assert stats()["power"] == expected[0]["power"], "the second window ended a cycle early"
    await drive(True, words[1], 1)
    await drive(False, words[0], 8)
    snapshot = stats()
    assert (snapshot["power"], snapshot["peak"]) == (expected[1]["power"], expected[1]["peak"]), (
        f"second window: power {snapshot['power']}, peak {snapshot['peak']}, expected {expected[1]}")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic clears time, loop and statistics, and a beat in the first cycle after
    reset is taken."""
    bench = IngressBench(dut, 16, default_config(mode=1, dc_shift=3, stat_log2_window=2))
    await bench.start()
    for round_index in range(4):
        for _ in range(100 + 37 * round_index):
            await bench.cycle(bench.rng.random() < 0.85, bench.random_word(),
                              run_start=bench.rng.random() < 0.05, measure=True)
        # Reset lands mid-cycle with the port busy
        await Timer(0.7, unit="ns")
        dut.adc_valid.value = 1
        await bench.reset()
        await bench.cycle(True, bench.random_word(), measure=True)
        await bench.cycle(True, bench.random_word(), run_start=True)
    await bench.idle(LATENCY + 6)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_time_stamp_follows_control_time(dut):
    """Every beat carries control_time of the cycle its samples were at the port, also when the
    counter jumps, wraps or steps back, and on the first beat after a gap."""
    bench = IngressBench(dut, 17, default_config())
    await bench.start()
    jumps = [
        (1 << 63) - 5 * TIME_STEP,  # across bit 63
        (1 << 64) - 3 * TIME_STEP,  # through the wrap to zero
        (1 << 32) - TIME_STEP,  # across the lower word
        5 * TIME_STEP,  # backwards
        bench.rng.getrandbits(64),  # any value, low bits included
    ]
    for _ in range(10):
        await bench.cycle(True, bench.random_word())
    for index, target in enumerate(jumps):
        # Jump on a valid cycle, then once more into a gap
        await bench.cycle(True, bench.random_word(), time=target)
        for step in range(12):
            await bench.cycle(step < 4 or bench.rng.random() < 0.8, bench.random_word())
        await bench.cycle(False, 0, time=target ^ (0xA5 << (8 * index)))
        await bench.cycle(True, bench.random_word())
    await bench.idle(LATENCY + 2)
    for target in jumps:
        assert target & TIME_MASK in bench.stamps_seen, f"no beat stamped {target:#x}"
    assert 0 in bench.stamps_seen, "no beat stamped after the wrap"

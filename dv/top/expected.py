"""Expected records of a run, from the model, with the configuration allowed to change per capture.

The model's own capture() takes one configuration for a whole run. A back-end change in the
middle of a run (P, format, floor removal) gives later captures other spans and formats, so
we walk the model's chip stream here capture by capture, and take the clip and gap rules
from the model's capture().
"""

import copy

import numpy as np
from tbs_model import KIND_SCRAMBLED, Config, Header, accumulate, front_end, scrambled_capture
from tbs_model.capture import Capture, correlate_capture
from tbs_model.frontend import capture_timestamp

TIME_PER_CYCLE = 128


class RunModel:
    """One run in shared-reference mode: the chip stream from its start beat, and its captures.

    stream is a stimulus.Stream, run_start the TB cycle of the run's start beat (or any cycle
    before the first valid beat that starts it), time_zero the TB cycle at which the block's
    timestamp counter reads 0.
    """

    def __init__(self, stream, run_start, time_zero, settings, max_cycle=None):
        last = stream.words.size if max_cycle is None else max(0, min(stream.words.size, max_cycle - stream.origin))
        self.words = stream.words[:last]
        self.valid = np.asarray(stream.valid[:last], dtype=bool)
        self.origin = stream.origin
        self.start_index = run_start - stream.origin
        self.time_origin = TIME_PER_CYCLE * (stream.origin - time_zero)
        self.chips = front_end(self.words, self.valid, settings, self.start_index)
        self.gaps = np.nonzero(~self.valid)[0]

        # Beats before the resampler go to the capture of the first chip of their beat
        chips = self.chips
        self.beats = np.arange(chips.run_start_beat, chips.beat_clips.size)
        owner = np.searchsorted(chips.beat, self.beats, side="left")
        inside = (owner < chips.beat.size)
        owner = np.where(inside & (chips.beat[np.minimum(owner, chips.beat.size - 1)] == self.beats), owner, owner - 1)
        self.beat_first_chip = owner

    @property
    def chip_count(self):
        return self.chips.ontime_i.size

    def chip_cycle(self, chip):
        """TB cycle of the beat that holds a chip's on-time instant."""
        return self.origin + int(self.chips.beat_cycle[self.chips.beat[chip]])

    def _span(self, first_chip, span):
        """Clips, sample-gap flag and first and last beat cycles of the chips of one capture."""
        chips = self.chips
        window = slice(first_chip, first_chip + span)
        owned = (self.beat_first_chip >= first_chip) & (self.beat_first_chip < first_chip + span)
        clips = int(chips.beat_clips[self.beats[owned]].sum()) + int(chips.chip_clips[window].sum())
        first_cycle = chips.beat_cycle[chips.beat[first_chip]]
        last_cycle = chips.beat_cycle[chips.beat[first_chip + span - 1]]
        flags = 0
        if np.any((self.gaps > first_cycle) & (self.gaps < last_cycle)):
            flags |= 1 << 1
        return clips, flags, int(first_cycle), int(last_cycle)

    def capture(self, config, first_chip, sequence, index=0):
        """The capture that starts at first_chip (a multiple of N) with this configuration."""
        length = config.code_length
        span = config.periods * length
        if first_chip + span > self.chip_count:
            return None
        chips = self.chips
        window = slice(first_chip, first_chip + span)
        bins = np.arange(span) % length
        accumulated = accumulate(bins, chips.ontime_i[window], chips.ontime_q[window], chips.midchip_i[window],
                                 chips.midchip_q[window], length)
        clips, flags, first_cycle, last_cycle = self._span(first_chip, span)
        header = Header(sequence=sequence, length=length, codes=config.code_count, fmt=config.fmt,
                        mode=config.mode, periods_done=config.periods, flags=flags,
                        timestamp=capture_timestamp(chips, first_chip, self.time_origin), clips=clips)
        taps, applied, results, record = correlate_capture(config, accumulated, header, estimate_toa=True)
        out = Capture(index, first_chip, accumulated, taps, applied, header, results, record)
        out.config = config
        out.start_cycle = self.origin + first_cycle
        out.end_cycle = self.origin + last_cycle
        return out

    def scrambled(self, config, scramble, first_chip, sequence, position, index=0):
        """The scrambled capture that starts at first_chip, its keystream from `position`."""
        length = config.code_length
        span = scramble.span(length) * length
        if first_chip + span > self.chip_count:
            return None
        chips = self.chips
        window = slice(first_chip, first_chip + span)
        ontime = chips.ontime_i[window] + 1j * chips.ontime_q[window]
        midchip = chips.midchip_i[window] + 1j * chips.midchip_q[window]
        clips, flags, first_cycle, last_cycle = self._span(first_chip, span)
        header = Header(sequence=sequence, length=length, codes=1, fmt=config.fmt, mode=config.mode,
                        periods_done=0, flags=flags, timestamp=capture_timestamp(chips, first_chip, self.time_origin),
                        clips=clips)
        result = scrambled_capture(config, scramble, ontime, midchip, position, header)
        out = Capture(index, first_chip, None, [result.taps], [True], result.header, [result.result], result.record)
        out.config = config
        out.scramble = scramble
        out.position = position
        out.start_cycle = self.origin + first_cycle
        out.end_cycle = self.origin + last_cycle
        return out

    def pattern_captures(self, plan, configs, sequence_start=0):
        """Captures of a pattern run: plan is the list of tbs_model Planned entries from the run start,
        configs one Config or a function of the capture index."""
        pick = configs if callable(configs) else (lambda index: configs)
        out = []
        for index, planned in enumerate(plan):
            config = pick(index)
            first_chip = planned.start_period * config.code_length
            sequence = sequence_start + index
            if planned.kind == KIND_SCRAMBLED:
                result = self.scrambled(config, planned.scramble, first_chip, sequence, planned.position, index)
            else:
                result = self.capture(with_changes(config, periods=planned.periods), first_chip, sequence, index)
            if result is None:
                break
            result.planned = planned
            out.append(result)
        return out

    def captures(self, configs, sequence_start=0, count=None, first_chip=0):
        """Consecutive captures; configs is one Config or a function of the capture index."""
        pick = configs if callable(configs) else (lambda index: configs)
        out = []
        chip = first_chip
        index = 0
        while count is None or index < count:
            config = pick(index)
            result = self.capture(config, chip, sequence_start + index, index)
            if result is None:
                break
            out.append(result)
            chip += config.periods * config.code_length
            index += 1
        return out


def config_from(registers):
    """Model Config from a {offset: value} map of committed registers."""
    return Config.from_registers(dict(registers))


def with_changes(config, **fields):
    changed = copy.deepcopy(config)
    for name, value in fields.items():
        setattr(changed, name, value)
    return changed

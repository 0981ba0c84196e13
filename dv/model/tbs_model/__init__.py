"""Transaction-level NumPy model of the Tabernas-UWB baseband.

The shared-reference integer path (ingress to correlation) and compression are bit-exact
against the interface specification, and so is acquisition. The first-path estimator is the
study's behavioural reference. Scrambled captures (scrambled.py) take the same chips through
the live correlation against an AES-128 counter-mode keystream. The loop arithmetic is exact,
while a closed-loop tracking run (tracking.py) is behavioural in its timing and its elastic
buffer. Drops are not modelled.

Typical use::

    from tbs_model import Config, capture, mseq_slot, parse_record
    config = Config(code_length=127, periods=8)
    config.slots[0] = mseq_slot(7)
    expected = capture(config, words=stream)   # one Capture per complete capture
    expected[0].record                         # the bytes the ring slot must hold
"""

from .acquisition import (AcqResult, AcqSettings, Dwell, acquire, alignment, allowed_dwells, ingress_chips,
                          loss_period)
from .capture import (MODE_SHARED_REF, MODE_TRACKING, Capture, Config, capture, capture_chips,
                      code_memory_write_refused, commit_refused_by_stride, ring_init_refused)
from .channel import Channel, Path, converter_samples, converter_words, pack_words, unpack_words
from .codes import (GOLD7_TAPS, MSEQ_TAPS, SLOT_GOLD, SLOT_MEMORY, SLOT_MSEQ, SLOT_UNUSED, Lfsr, Slot,
                    gold_slot, memory_slot, memory_words, mseq, mseq_slot)
from .compress import (FORMAT_BLOCK_FLOAT, FORMAT_RAW, FORMAT_TAP_FLOAT, block_float, exponent_for,
                       float32_truncated, rne, statistics, tap_float)
from .core import accumulate, code_taps, correlate
from .firstpath import FirstPath, FirstPathEstimator
from .frontend import RunSettings, derotate, farrow, front_end, load_farrow_table, sin_cos
from .loops import CORDIC_ANGLES, TrackingLoops, TrackSettings, cordic, fingers, normalize
from .pulse import ROLL_OFF, raised_cosine
from .record import (KIND_PERIODIC, KIND_SCRAMBLED, SPACING_CHIP, SPACING_HALF, Header, code_taps_count,
                     gap_free_limit, interleave, pack_record, pack_stub, parse_header, parse_payload, parse_record,
                     payload_beats, record_bytes, scrambled_record_bytes)
from .scrambled import (HOLD_CYCLES, Planned, ScrambleSet, ScrambledCapture, chip_position, keystream_blocks,
                        keystream_bits, keystream_chips, largest_record, live_taps, next_capture, registers_of,
                        schedule, scramble_commit_errors, scrambled_capture, transmitter_chips, window_statistics)

__all__ = [name for name in dir() if not name.startswith("_")]

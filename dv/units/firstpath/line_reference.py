"""The estimator on a scrambled capture's window: a line of 64 taps, not a circle.

No tap exists before the window's first tap or after its last, so the line is placed between
runs of zero taps, and the search back starts no earlier than the first tap. Everything else is
the model's estimator. The delay is counted in 1/64 chip from the window's tap 0 and is negative
for a path a little before it.
"""

import numpy as np

from tbs_model.firstpath import MASK_FIRST, MASK_LAST, RANGE_SHIFT, FirstPathEstimator

LINE_CHIPS = 64
MARGIN_CHIPS = 64
FRACTION = 64


class LineEstimator(FirstPathEstimator):
    """The model's estimator with its search back cut at half-chip index first_tap."""

    def __init__(self, first_tap, **kwargs):
        super().__init__(**kwargs)
        self.first_tap = first_tap

    def _search_back(self, residual, peak, peak_power, noise_mean, floor=None):
        size = residual.size
        power = np.abs(residual) ** 2
        taps = np.arange(max(peak - 2 * self.window, self.first_tap), peak - 1)
        if taps.size == 0:
            return None
        level = power[taps % size]
        later = power[(taps[:, None] + np.arange(MASK_FIRST, MASK_LAST + 1)[None, :]) % size]
        threshold = max(self.factor * noise_mean, peak_power / 2 ** RANGE_SHIFT)
        accept = (level > threshold) & np.all(level[:, None] >= self.mask * later, axis=1)
        hits = np.nonzero(accept)[0]
        if hits.size == 0:
            return None
        first = int(taps[hits[0]])
        for _ in range(3):
            if first + 1 < peak - 1 and power[(first + 1) % size] > power[first % size]:
                first += 1
            else:
                break
        return first


def line_estimate(ontime, midchip, noise_mean, factor, window):
    """(delay from tap 0 in 1/64 chip, earlier path found) for one scrambled window."""
    assert len(ontime) == LINE_CHIPS and len(midchip) == LINE_CHIPS
    margin = np.zeros(MARGIN_CHIPS, dtype=complex)
    estimator = LineEstimator(2 * MARGIN_CHIPS, factor=factor / 256.0,
                              window_chips=min(window, 64), fixed_point=True)
    result = estimator.estimate(np.concatenate([margin, ontime, margin]),
                                np.concatenate([margin, midchip, margin]), noise_mean)
    return int(result.delay) - FRACTION * MARGIN_CHIPS, bool(result.earlier_path)

"""Accumulation, correlation and m-sequence floor removal, exact in integers."""

import numpy as np

BIN_BITS = 26
TAP_BITS = 36


def fits(values, bits):
    limit = 1 << (bits - 1)
    return bool(np.all((values >= -limit) & (values < limit)))


def accumulate(bins, ontime_i, ontime_q, midchip_i, midchip_q, length):
    """Sum each chip's on-time and mid-chip values into its bin, per rail.

    Returns (B_i, B_q, Bm_i, Bm_q), each an int64 array of length N.
    """
    out = []
    for values in (ontime_i, ontime_q, midchip_i, midchip_q):
        total = np.zeros(length, dtype=np.int64)
        np.add.at(total, np.asarray(bins, dtype=np.int64), np.asarray(values, dtype=np.int64))
        if not fits(total, BIN_BITS):
            raise OverflowError("bin outside 26 bits")
        out.append(total)
    return tuple(out)


def correlate(rail, code):
    """R[t] = sum over m of rail[(t+m) mod N] * code[m], exact (int64)."""
    rail = np.asarray(rail, dtype=np.int64)
    code = np.asarray(code, dtype=np.int64)
    length = rail.size
    index = (np.arange(length)[:, None] + np.arange(length)[None, :]) % length
    return rail[index] @ code


def code_taps(bins, code, floor_removal):
    """On-time and mid-chip taps of one code, with floor removal where the code allows it.

    bins is (B_i, B_q, Bm_i, Bm_q). Returns (R_i, R_q, M_i, M_q, floor_applied). With the
    slot's floor-removal flag set and a code sum S of +1 or -1, S * sum(bins) is added to
    every tap. With the flag set and any other S, the taps are left alone and
    floor_applied is False.
    """
    taps = [correlate(rail, code) for rail in bins]
    applied = True
    if floor_removal:
        total = int(np.sum(code))
        if total in (1, -1):
            taps = [tap + total * int(np.sum(rail)) for tap, rail in zip(taps, bins)]
        else:
            applied = False
    for tap in taps:
        if not fits(tap, TAP_BITS):
            raise OverflowError("tap outside 36 bits")
    return (*taps, applied)

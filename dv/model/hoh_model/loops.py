import math

import numpy as np

from . import chanest

LOCK_ACQUIRING, LOCK_LOCKED, LOCK_HOLDOVER, LOCK_LOST = range(4)
LOCK_NAMES = ("ACQUIRING", "LOCKED", "HOLDOVER", "LOST")
MAX_PAIR_SYMBOLS = 4
SETTLE_SHIFT = 3
SET_STEPS = 16
ERROR_MAX = (1 << 15) - 1


class LoopParams:
    """defaults are the reset values of DLL_*, FLL_*, LOCK_WINDOWS, LOCK_ERRORS and LOCK_SINR"""

    def __init__(self, **overrides):
        self.timing_gains = {"acquisition": (0x4000 / 65536, 0x0800 / 65536),
                             "tracking": (0x1000 / 65536, 0x0080 / 65536)}
        self.freq_gains = {"acquisition": (0x4000 / 65536, 0x0800 / 65536),
                           "tracking": (0x1000 / 65536, 0x0100 / 65536)}
        self.lock_slots = 20
        self.unlock_slots = 40
        self.timing_lock = 16 / 256
        self.freq_lock = 131 / 65536
        self.sinr_lock = 0
        self.settle_shift = SETTLE_SHIFT
        for name, value in overrides.items():
            setattr(self, name, value)


class FllPairs:
    """previous reference symbol of one cell and the consecutive and stale rules"""

    def __init__(self):
        self.previous = None

    def make_stale(self):
        self.previous = None

    def update(self, num, symbol_count, useful_start, valid, ls):
        """ls[(antenna, port)] = (k, values); returns (statistic, span) or None"""
        pair = None
        previous = self.previous
        if (valid and previous is not None
                and 0 < symbol_count - previous["count"] <= MAX_PAIR_SYMBOLS):
            statistic = 0j
            for key, (k, values) in ls.items():
                k_prev, values_prev = previous["ls"][key]
                aligned = chanest.interpolate(num, k_prev, values_prev, k)
                statistic += np.sum(values * np.conj(aligned))
            pair = (statistic, useful_start - previous["start"])
        self.previous = {"count": symbol_count, "start": useful_start, "ls": ls} if valid else None
        return pair


def pair_frequency(pairs, n_fft):
    """residual in subcarriers from the slot's pairs: angle of their sum over the mean span"""
    if not pairs:
        return None
    statistic = sum(pair[0] for pair in pairs)
    span = float(np.mean([pair[1] for pair in pairs]))
    return float(np.angle(statistic) * n_fft / (2 * np.pi * span)), statistic, span


class SecondOrderLoop:
    def __init__(self, value, gains):
        self.value = float(value)
        self.rate = 0.0
        self.gains = gains
        self.step = 0.0

    def update(self, error, mode):
        proportional, integral = self.gains[mode]
        self.rate += integral * error
        self.step = proportional * error + self.rate
        self.value += self.step

    def coast(self):
        self.step = self.rate
        self.value += self.step


def step_code(step, units):
    """the latest update's change in error codes, rounded half up and saturated to 16 bits"""
    return int(np.clip(math.floor(step * units + 0.5), -ERROR_MAX - 1, ERROR_MAX))


def correct_code(code, step, units):
    """an error measured one set back, referred to the latest set"""
    return int(np.clip(int(code) - step_code(step, units), -ERROR_MAX - 1, ERROR_MAX))


SETTLED_MAX = (1 << 19) - 1


def settle(settled, code, shift):
    """leaky sum S <- S - floor(S / 2^shift) + e, which holds 2^shift times the mean error

    The first error after a load fills the sum (S = e 2^shift), so a fresh sum never reads as
    settled. S saturates to 20 bits.
    """
    if settled is None:
        value = code << shift
    else:
        value = settled - (settled >> shift) + code
    return int(np.clip(value, -SETTLED_MAX - 1, SETTLED_MAX))


class LockDetector:
    def __init__(self, params):
        self.params = params
        self.state = LOCK_ACQUIRING
        self.good_run = 0
        self.fail_run = 0
        self.settled_timing = None
        self.settled_freq = None

    def mode(self):
        return "tracking" if self.state in (LOCK_LOCKED, LOCK_HOLDOVER) else "acquisition"

    def passes(self, sinr_code):
        params = self.params
        shift = params.settle_shift
        timing = self.settled_timing or 0
        freq = self.settled_freq or 0
        return (abs(timing) <= round(params.timing_lock * 256) << shift
                and abs(freq) <= round(params.freq_lock * 65536) << shift
                and sinr_code >= params.sinr_lock)

    def update(self, measured, timing_code, freq_code, sinr_code, freq_valid=True, masked=False):
        """codes as in the record: timing_error, freq_error and sinr

        The test is on the settled errors, so a loop still ringing after a seed error is not
        declared locked while its single-slot error happens to be small. A masked slot is skipped:
        it leaves both runs as they are, and a locked cell reports it as HOLDOVER.
        """
        if masked:
            if self.state in (LOCK_LOCKED, LOCK_HOLDOVER):
                self.state = LOCK_HOLDOVER
            return self.state
        shift = self.params.settle_shift
        if measured:
            self.settled_timing = settle(self.settled_timing, int(timing_code), shift)
            if freq_valid:
                self.settled_freq = settle(self.settled_freq, int(freq_code), shift)
        good = measured and self.passes(sinr_code)
        if self.state in (LOCK_ACQUIRING, LOCK_LOST):
            self.good_run = self.good_run + 1 if good else 0
            if self.good_run >= self.params.lock_slots:
                self.state = LOCK_LOCKED
                self.fail_run = 0
            return self.state
        self.fail_run = 0 if good else self.fail_run + 1
        self.good_run = 0
        if self.fail_run >= self.params.unlock_slots:
            self.state = LOCK_LOST
        else:
            self.state = LOCK_LOCKED if measured else LOCK_HOLDOVER
        return self.state

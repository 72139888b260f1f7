import numpy as np

from . import chanest

LOCK_ACQUIRING, LOCK_LOCKED, LOCK_HOLDOVER, LOCK_LOST = range(4)
LOCK_NAMES = ("ACQUIRING", "LOCKED", "HOLDOVER", "LOST")
MAX_PAIR_SYMBOLS = 4


class LoopParams:
    """defaults are the reset values of DLL_*, FLL_*, LOCK_WINDOWS, LOCK_ERRORS and LOCK_SINR"""

    def __init__(self, **overrides):
        self.timing_gains = {"acquisition": (0x4000 / 65536, 0x0400 / 65536),
                             "tracking": (0x1000 / 65536, 0x0080 / 65536)}
        self.freq_gains = {"acquisition": (0x4000 / 65536, 0x0800 / 65536),
                           "tracking": (0x1000 / 65536, 0x0100 / 65536)}
        self.lock_slots = 20
        self.unlock_slots = 40
        self.timing_lock = 64 / 256
        self.freq_lock = 655 / 65536
        self.sinr_lock = 0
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

    def update(self, error, mode):
        proportional, integral = self.gains[mode]
        self.rate += integral * error
        self.value += proportional * error + self.rate

    def coast(self):
        self.value += self.rate


class LockDetector:
    def __init__(self, params):
        self.params = params
        self.state = LOCK_ACQUIRING
        self.good_run = 0
        self.fail_run = 0

    def mode(self):
        return "tracking" if self.state in (LOCK_LOCKED, LOCK_HOLDOVER) else "acquisition"

    def passes(self, timing_code, freq_code, sinr_code):
        params = self.params
        return (abs(timing_code) <= round(params.timing_lock * 256)
                and abs(freq_code) <= round(params.freq_lock * 65536)
                and sinr_code >= params.sinr_lock)

    def update(self, measured, timing_code, freq_code, sinr_code):
        """codes as in the record: timing_error, freq_error and sinr"""
        good = measured and self.passes(timing_code, freq_code, sinr_code)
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

"""Floating-point model of the search path, written from doc/search.rst."""

import numpy as np

ROOTS = (25, 29, 34)
HALF_FRAME = 9600
WINDOW = 128
SEGMENT = 32
REPLICA_SCALE = 32
ENERGY_REFERENCE = 2.0 ** 23
HYPOTHESES = np.arange(-4, 5)
PEAK_LIST_LEN = 16


def pss_bins(u):
    """Frequency-domain sequence on a 128-bin grid, DC empty."""
    n = np.arange(62)
    d = np.where(n < 31,
                 np.exp(-1j * np.pi * u * n * (n + 1) / 63),
                 np.exp(-1j * np.pi * u * (n + 1) * (n + 2) / 63))
    k = np.where(n < 31, n - 31, n - 30)
    grid = np.zeros(128, complex)
    grid[k % 128] = d
    return grid


def pss_time(u):
    return np.fft.ifft(pss_bins(u)) * 128


def replica_codes(u):
    x = pss_time(u) * REPLICA_SCALE
    return np.round(x.real).astype(int) + 1j * np.round(x.imag).astype(int)


def window_metrics(samples, replicas):
    """Per window end n: metric (x 2^16) of each root at each hypothesis.

    samples: array (2, N) complex; replicas: list of three 128-sample arrays.
    Returns metric (N, 3, 9) and window energy (N,); windows with n < 127 are left at zero.
    """
    count = samples.shape[1]
    metric = np.zeros((count, 3, len(HYPOTHESES)))
    energy = np.zeros(count)
    power = np.abs(samples) ** 2
    cumulative = np.concatenate([np.zeros((2, 1)), np.cumsum(power, axis=1)], axis=1)
    ends = np.arange(WINDOW - 1, count)
    energy[ends] = (cumulative[:, ends + 1] - cumulative[:, ends + 1 - WINDOW]).sum(axis=0)
    rotation = np.exp(-1j * np.pi / 4 * np.outer(HYPOTHESES, np.arange(4)))
    for root, replica in enumerate(replicas):
        total = np.zeros((len(ends), len(HYPOTHESES)))
        for antenna in range(2):
            partial = np.zeros((len(ends), 4), complex)
            for segment in range(4):
                taps = np.conj(replica[segment * SEGMENT:(segment + 1) * SEGMENT])
                for t in range(SEGMENT):
                    offset = segment * SEGMENT + t - (WINDOW - 1)
                    partial[:, segment] += samples[antenna, ends + offset] * taps[t]
            hyp = partial @ rotation.T
            total += np.abs(hyp) ** 2
        with np.errstate(divide="ignore", invalid="ignore"):
            value = total / (energy[ends, None] * ENERGY_REFERENCE) * 65536.0
        value[~np.isfinite(value)] = 0.0
        metric[ends, root, :] = value
    return metric, energy


def local_peaks(values, positions_valid=None):
    """Local maxima over +-2 positions, cyclic, earlier neighbours win ties."""
    left1 = np.roll(values, 1)
    left2 = np.roll(values, 2)
    right1 = np.roll(values, -1)
    right2 = np.roll(values, -2)
    keep = (values > left1) & (values > left2) & (values >= right1) & (values >= right2)
    return keep


SIDE_SPAN = 128
SIDE_RATIO = 4
LIST_HELD = 24


def cyclic_distance(first, second):
    gap = abs(int(first) - int(second)) % HALF_FRAME
    return min(gap, HALF_FRAME - gap)


def decision_order():
    """Positions in the order the list decides them: 2 to 9,599, then 0 and 1."""
    return np.concatenate((np.arange(2, HALF_FRAME), np.arange(2)))


def side_peak(stronger, weaker):
    """Ratio of stronger to weaker when the side-peak rule applies to the pair, else None.

    Entries are (value, root, position); the rule holds between entries of one root less than
    SIDE_SPAN positions apart.
    """
    if stronger[1] != weaker[1] or cyclic_distance(stronger[2], weaker[2]) >= SIDE_SPAN:
        return None
    return stronger[0] / max(weaker[0], 1e-9)

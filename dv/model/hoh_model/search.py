import numpy as np
from scipy import signal

from . import lte

SEGMENTS = 4
SEGMENT_LEN = 32
WINDOW = SEGMENTS * SEGMENT_LEN
HYPOTHESES = np.arange(-4, 5)
HYPOTHESIS_HZ = 7_500
SUPPRESS = 2
# reset DETECT_THRESHOLD, 0x6000 in 2^-16 units
DETECT_THRESHOLD_RESET = 0x6000 / 65536


def replicas():
    return np.stack([lte.pss_replica(root) for root in lte.PSS_ROOTS])


def window_metric(samples, invalid, replica_set=None):
    """metric[root, j], hypothesis[root, j], spoiled[j] for the window starting at each sample j

    samples is [antenna, j] at 1.92 Msps. The metric is sum over antennas of |C|^2 divided by the
    window energy of both antennas times the replica energy, so it lies in [0, 1].
    """
    samples = np.atleast_2d(samples)
    replica_set = replicas() if replica_set is None else replica_set
    positions = samples.shape[1] - WINDOW + 1
    rotations = np.exp(-1j * np.pi / 4 * np.outer(HYPOTHESES, np.arange(SEGMENTS)))
    metric = np.zeros((len(replica_set), positions))
    hypothesis = np.zeros((len(replica_set), positions), dtype=int)

    energy = np.zeros(positions)
    for row in samples:
        energy += np.convolve(np.abs(row) ** 2, np.ones(WINDOW), mode="valid")

    for root, replica in enumerate(replica_set):
        power = np.zeros((HYPOTHESES.size, positions))
        for row in samples:
            partial = np.zeros((SEGMENTS, positions), dtype=complex)
            for segment in range(SEGMENTS):
                piece = replica[segment * SEGMENT_LEN:(segment + 1) * SEGMENT_LEN]
                full = signal.correlate(row, piece, mode="valid", method="fft")
                partial[segment] = full[segment * SEGMENT_LEN:segment * SEGMENT_LEN + positions]
            power += np.abs(rotations @ partial) ** 2
        replica_energy = np.sum(np.abs(replica) ** 2)
        normalized = power / np.maximum(energy * replica_energy, 1e-30)[None, :]
        hypothesis[root] = HYPOTHESES[np.argmax(normalized, axis=0)]
        metric[root] = normalized.max(axis=0)

    spoiled = np.convolve(np.asarray(invalid, dtype=int), np.ones(WINDOW, dtype=int), mode="valid") > 0
    return metric, hypothesis, spoiled


def accumulate(metric, hypothesis, spoiled, first_position, half_frames):
    """non-coherent sum over half-frames of a search cycle starting at window first_position

    The first half-frame writes, later ones add; a spoiled window adds nothing and, in the first
    half-frame, is written as zero. The stored hypothesis is the one of the last write.
    """
    roots = metric.shape[0]
    total = np.zeros((roots, lte.SEARCH_HALF_FRAME))
    last_hypothesis = np.zeros((roots, lte.SEARCH_HALF_FRAME), dtype=int)
    for half in range(half_frames):
        start = first_position + half * lte.SEARCH_HALF_FRAME
        span = slice(start, start + lte.SEARCH_HALF_FRAME)
        if start + lte.SEARCH_HALF_FRAME > metric.shape[1]:
            raise IndexError("record too short for the configured half-frames")
        good = ~spoiled[span]
        if half == 0:
            total = np.where(good[None, :], metric[:, span], 0.0)
            last_hypothesis = np.where(good[None, :], hypothesis[:, span], 0)
        else:
            total = total + np.where(good[None, :], metric[:, span], 0.0)
            last_hypothesis = np.where(good[None, :], hypothesis[:, span], last_hypothesis)
    return total, last_hypothesis


def peak_list(total, last_hypothesis, threshold, length=16):
    """top entries, each suppressed by a strictly larger same-root entry within +-2 positions"""
    roots, positions = total.shape
    candidates = []
    for root in range(roots):
        values = total[root]
        larger_near = np.zeros(positions, dtype=bool)
        for shift in range(-SUPPRESS, SUPPRESS + 1):
            if shift:
                larger_near |= np.roll(values, shift) > values
        keep = np.flatnonzero((values >= threshold) & ~larger_near)
        candidates += [(float(values[p]), root, int(p)) for p in keep]
    candidates.sort(key=lambda item: (-item[0], item[1], item[2]))
    return [{"root": root, "position": position, "hypothesis": int(last_hypothesis[root, position]),
             "metric": value} for value, root, position in candidates[:length]]


def search(decimated, invalid, first_position, half_frames, threshold, position_base=0):
    """peak list of one cycle; position_base is the decimated index of metric column 0"""
    metric, hypothesis, spoiled = window_metric(decimated, invalid)
    total, last_hypothesis = accumulate(metric, hypothesis, spoiled, first_position, half_frames)
    peaks = peak_list(total, last_hypothesis, threshold)
    last_half = first_position + (half_frames - 1) * lte.SEARCH_HALF_FRAME
    for peak in peaks:
        peak["search_index"] = position_base + last_half + peak["position"]
        peak["position"] = (position_base + first_position + peak["position"]) % lte.SEARCH_HALF_FRAME
    return peaks, total


def first_cycle_column(position_base):
    """column of the first window at a half-frame boundary of the decimated index"""
    return (-position_base) % lte.SEARCH_HALF_FRAME


def hypothesis_subcarriers(hypothesis):
    return hypothesis * HYPOTHESIS_HZ / lte.SUBCARRIER_HZ

import numpy as np
from scipy import signal

from . import decim, lte

SEGMENTS = 4
SEGMENT_LEN = 32
WINDOW = SEGMENTS * SEGMENT_LEN
HYPOTHESES = np.arange(-4, 5)
HYPOTHESIS_HZ = 7_500
SUPPRESS = 2
SIDE_SPAN = 128
LIST_HELD = 24
SIDE_RATIO = 4
# reset DETECT_THRESHOLD (0x1D80 in 2^-16 units) and HALF_FRAMES
DETECT_THRESHOLD_RESET = 0x1D80 / 65536
HALF_FRAMES_RESET = 2


def replicas():
    return np.stack([lte.pss_replica(root) for root in lte.PSS_ROOTS])


def window_metric(samples, invalid, replica_set=None, bandwidth=0):
    """metric[root, j], hypothesis[root, j], spoiled[j] for the window starting at each sample j

    samples is [antenna, j] at 1.92 Msps. The metric is sum over antennas of |C|^2 divided by the
    window energy of both antennas times the replica energy, so it lies in [0, 1]. Behind the band
    stage (every bandwidth code but 0) the energy is referred to the white noise it passes, so that
    noise alone gives the same metric at every bandwidth.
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
        if lte.bw_code(bandwidth):
            normalized *= decim.band_noise_gain()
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


def cyclic_distance(first, second):
    gap = abs(int(first) - int(second)) % lte.SEARCH_HALF_FRAME
    return min(gap, lte.SEARCH_HALF_FRAME - gap)


def local_maxima(total, last_hypothesis, threshold):
    """(value, root, position, hypothesis) in the order the list sees them: positions 2 to 9,599, then 0 and 1"""
    roots, positions = total.shape
    keep = np.zeros_like(total, dtype=bool)
    for root in range(roots):
        values = total[root]
        before = (np.roll(values, 1) < values) & (np.roll(values, 2) < values)
        after = (np.roll(values, -1) <= values) & (np.roll(values, -2) <= values)
        keep[root] = before & after & (values >= threshold)
    order = np.concatenate((np.arange(SUPPRESS, positions), np.arange(SUPPRESS)))
    return [(float(total[root, p]), root, int(p), int(last_hypothesis[root, p]))
            for p in order for root in range(roots) if keep[root, p]]


def suppresses(stronger, weaker):
    """an entry hides a candidate, or a candidate removes an entry, of its own root"""
    return (stronger[1] == weaker[1] and cyclic_distance(stronger[2], weaker[2]) < SIDE_SPAN
            and stronger[0] > SIDE_RATIO * weaker[0])


def peak_list(total, last_hypothesis, threshold, length=16):
    """best entries after the side-peak rule, applied in the order the list sees candidates

    A candidate is dropped when an entry suppresses it. Otherwise it is inserted after every
    entry at least as large, the entries it suppresses are removed, and the list is cut to its
    held length. The best length entries are handed over.
    """
    entries = []
    for candidate in local_maxima(total, last_hypothesis, threshold):
        if any(suppresses(entry, candidate) for entry in entries):
            continue
        place = sum(1 for entry in entries if entry[0] >= candidate[0])
        entries.insert(place, candidate)
        entries = [entry for entry in entries[:LIST_HELD] if not suppresses(candidate, entry)]
    return [{"root": root, "position": position, "hypothesis": int(last_hypothesis[root, position]),
             "metric": value} for value, root, position, _ in entries[:length]]


def search(decimated, invalid, first_position, half_frames, threshold, position_base=0, bandwidth=0):
    """peak list of one cycle; position_base is the decimated index of metric column 0"""
    metric, hypothesis, spoiled = window_metric(decimated, invalid, bandwidth=bandwidth)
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

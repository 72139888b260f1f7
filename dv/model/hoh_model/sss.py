import functools

import numpy as np

from . import lte

CONF_MAX = (1 << 16) - 1

# hoh_sss_pos_e order: (tdd, extended_cp)
POSITIONS = ((False, False), (False, True), (True, False), (True, True))


# groups of adjacent pss elements over which each root's channel is taken as constant, as
# (first, end) element ranges, three on each side of DC
CHANNEL_GROUPS = ((0, 10), (10, 21), (21, 31), (31, 41), (41, 52), (52, 62))


def sync_elements(spectrum, shift):
    half = spectrum.size // 2
    return spectrum[lte.sync_subcarriers() + shift + half]


def delivered(shift):
    """pss elements whose label at the shift is delivered (never DC, at most 31 from it)"""
    labels = lte.sync_subcarriers() + shift
    return (labels != 0) & (np.abs(labels) <= 31)


@functools.lru_cache(maxsize=None)
def joint_weights(sector, shift=0):
    """the sector's row of the least-squares pseudo-inverse of each group, per element, over the
    elements delivered at the shift"""
    references = np.stack([lte.pss_sequence(root) for root in lte.PSS_ROOTS], axis=1)
    present = delivered(shift)
    weights = np.zeros(references.shape[0], dtype=complex)
    for first, end in CHANNEL_GROUPS:
        rows = np.arange(first, end)[present[first:end]]
        weights[rows] = np.linalg.pinv(references[rows])[sector]
    return weights


def joint_channel(elements, sector, shift=0):
    """channel of the sector's root, estimated jointly with the other two roots per group"""
    weights = joint_weights(sector, shift)
    channel = np.zeros(elements.size, dtype=complex)
    for first, end in CHANNEL_GROUPS:
        channel[first:end] = np.sum(weights[first:end] * elements[first:end])
    return channel


def pss_check(pss_spectra, sector, shifts=(-1, 0, 1), joint=True):
    """best element shift and the per-antenna pss channel at it, joint or element by element"""
    reference = lte.pss_sequence(lte.PSS_ROOTS[sector])
    scores = []
    for shift in shifts:
        # energy of the coherent sums over each group, so that a timing slope does not cancel them
        score = 0.0
        for spectrum in pss_spectra:
            products = sync_elements(spectrum, shift) * np.conj(reference)
            score += sum(np.abs(np.sum(products[first:end])) ** 2 for first, end in CHANNEL_GROUPS)
        scores.append(score)
    shift = shifts[int(np.argmax(scores))]
    if joint:
        channel = [joint_channel(sync_elements(spectrum, shift), sector, shift) for spectrum in pss_spectra]
    else:
        channel = [sync_elements(spectrum, shift) * np.conj(reference) for spectrum in pss_spectra]
    return shift, channel, scores


def detect(sss_spectra, channel, shift, sector, table, signs):
    """sss_spectra[position][antenna] logical spectra, or None for a position not measured

    Returns the best (position, group, half-frame), the best and second-best metrics over every
    position and candidate, and the confidence 10 log10(best / second) in 1/256 dB.
    """
    weights = np.asarray(table) * np.asarray(signs)[sector][None, :]
    metrics = np.full((len(POSITIONS), weights.shape[0]), -1.0)
    for position, spectra in enumerate(sss_spectra):
        if spectra is None:
            continue
        products = sum(sync_elements(spectrum, shift) * np.conj(estimate)
                       for spectrum, estimate in zip(spectra, channel))
        metrics[position] = np.abs(weights @ products) ** 2
    order = np.argsort(metrics, axis=None)[::-1]
    best_position, best_candidate = np.unravel_index(order[0], metrics.shape)
    second_position, second_candidate = np.unravel_index(order[1], metrics.shape)
    best = metrics[best_position, best_candidate]
    second = max(metrics[second_position, second_candidate], 0.0)
    group, half_frame = lte.candidate_split(int(best_candidate))
    if best <= 0:
        confidence = 0
    elif second <= 0:
        confidence = CONF_MAX
    else:
        confidence = min(int(np.round(2560 * np.log10(best / second))), CONF_MAX)
    tdd, extended_cp = POSITIONS[best_position]
    return {"position": int(best_position), "group": group, "half_frame": half_frame,
            "tdd": tdd, "extended_cp": extended_cp, "best": float(best), "second": float(second),
            "confidence": confidence,
            "cell_id": 3 * group + sector, "metrics": metrics}


def sss_window_start(num_for_position, pss_useful_start, tdd):
    """useful start of the sss symbol given the pss useful start, for one position"""
    num = num_for_position
    pss_at, sss_at = lte.sync_positions(num, tdd)
    pss_slot, pss_symbol = pss_at[0]
    sss_slot, sss_symbol = sss_at[0]
    return pss_useful_start - (num.useful_start(pss_slot, pss_symbol) - num.useful_start(sss_slot, sss_symbol))

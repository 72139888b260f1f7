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


# adjacent groups on one side of DC, whose centres lie 10.5 subcarriers apart
RAMP_PAIRS = (0, 1, 3, 4)
# the ramp is applied in steps of 1/63 turn, the steps of the PSS phase table
RAMP_STEPS = 63
ANGLE_ONE = 1 << 16


def group_sums(elements, weights):
    return np.array([np.sum(weights[first:end] * elements[first:end]) for first, end in CHANNEL_GROUPS])


def ramp_angle(sums):
    """phase advance between adjacent groups in 2^-16 turn, from the group estimates of every antenna"""
    total = sum(antenna[pair + 1] * np.conj(antenna[pair]) for antenna in sums for pair in RAMP_PAIRS)
    angle = int(np.round(np.angle(total) / (2 * np.pi) * ANGLE_ONE))
    return min(max(angle, -ANGLE_ONE // 2), ANGLE_ONE // 2 - 1)


def ramp_turns(angle):
    """exp(-j 2 pi r(n) / 63) per element, with r(n) the ramp at the element's subcarrier k in 1/63
    turn, rounded: the group spacing of 10.5 subcarriers makes it 6 angle k / 2^16"""
    steps = np.floor((6 * angle * lte.sync_subcarriers() + ANGLE_ONE // 2) / ANGLE_ONE).astype(int) % RAMP_STEPS
    return np.exp(-2j * np.pi * steps / RAMP_STEPS)


def joint_channels(elements, sector, shift=0):
    """channel of the sector's root per antenna, estimated jointly with the other two roots per
    group after removing the phase ramp that a timing error puts across the band

    A first pass gives each group's estimate, and the phase between adjacent groups gives the
    ramp. The elements are turned back by it, solved again per group, and the ramp is put back on
    each element's channel, so that the SSS products see the same ramp as their own elements.
    """
    weights = joint_weights(sector, shift)
    turns = ramp_turns(ramp_angle([group_sums(antenna, weights) for antenna in elements]))
    channels = []
    for antenna in elements:
        sums = group_sums(antenna * turns, weights)
        channel = np.zeros(antenna.size, dtype=complex)
        for (first, end), value in zip(CHANNEL_GROUPS, sums):
            channel[first:end] = value
        channels.append(channel * np.conj(turns))
    return channels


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
        channel = joint_channels([sync_elements(spectrum, shift) for spectrum in pss_spectra], sector, shift)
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

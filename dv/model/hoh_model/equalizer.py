import numpy as np

from . import chanest

UNIT = 8192
MODE_MMSE, MODE_MRC = 0, 1


def full_channel(num, k_known, values):
    """estimate on every occupied subcarrier k, ascending"""
    return chanest.interpolate(num, k_known, values, num.subcarriers())


def time_interpolate(before, after, t_before, t_after, t):
    """linear in time between bracketing reference symbols; after=None holds the last estimate"""
    if after is None:
        return before
    weight = (t - t_before) / (t_after - t_before)
    return before + weight * (after - before)


def equalize(received, channel, noise, mode=MODE_MMSE):
    """received[antenna, k], channel[antenna, port, k], noise per element

    Returns unbiased estimates [layer, k] and SINR [layer, k] as linear ratios. MMSE divides
    each layer by its own bias (W H)_ll, so a symbol sent at the pilot energy keeps unit power.
    """
    received = np.asarray(received)
    channel = np.asarray(channel)
    elements = received.shape[1]
    if mode == MODE_MRC:
        gain = np.sum(np.abs(channel[:, 0, :]) ** 2, axis=0)
        estimate = np.sum(np.conj(channel[:, 0, :]) * received, axis=0) / np.maximum(gain, 1e-30)
        sinr = gain / noise
        return estimate[None, :], sinr[None, :]

    estimates = np.zeros((2, elements), dtype=complex)
    sinr = np.zeros((2, elements))
    for k in range(elements):
        h = channel[:, :, k]
        gram = h.conj().T @ h + noise * np.eye(2)
        weights = np.linalg.solve(gram, h.conj().T)
        bias = np.real(np.diag(weights @ h))
        raw = weights @ received[:, k]
        estimates[:, k] = raw / bias
        sinr[:, k] = bias / np.maximum(1 - bias, 1e-12)
    return estimates, sinr


def output_codes(estimates, sinr):
    """element fields as on the equalized stream: 8,192 = 1.0 and SINR in 1/256 dB"""
    scaled = np.round(np.asarray(estimates) * UNIT)
    re = np.clip(scaled.real, -32768, 32767).astype(int)
    im = np.clip(scaled.imag, -32768, 32767).astype(int)
    sinr_codes = np.vectorize(chanest.db_code)(np.asarray(sinr))
    return re, im, sinr_codes


def evm_db(estimates, sent):
    error = np.mean(np.abs(np.asarray(estimates) - np.asarray(sent)) ** 2)
    return 10 * np.log10(error / np.mean(np.abs(np.asarray(sent)) ** 2))

import numpy as np

from .rotator import PHASE_STEPS


def forward(window):
    """unitary transform, so one unit per resource element at the generator's scale"""
    return np.fft.fft(window) / np.sqrt(window.size)


def inverse(spectrum):
    return np.fft.ifft(spectrum) * np.sqrt(spectrum.size)


def post_fft(bins, ifo, window_start, ramp_step):
    """logical spectrum indexed by k + N/2, k = bin - IFO wrapped to [-N/2, N/2)

    The common IFO phase is taken at the window start and the ramp is k * ramp_step in
    2^-32 turn.
    """
    n_fft = bins.size
    k = np.arange(-n_fft // 2, n_fft // 2)
    values = bins[np.mod(k + ifo, n_fft)]
    common = np.exp(-2j * np.pi * ifo * (window_start % n_fft) / n_fft)
    ramp = np.exp(2j * np.pi * np.mod(k * ramp_step, PHASE_STEPS) / PHASE_STEPS)
    return values * common * ramp


def ramp_step(backoff, fraction, n_fft):
    """ramp that moves CIR tap 0 from the window start back to the cell timing"""
    return int(np.round((backoff + fraction) / n_fft * PHASE_STEPS)) % PHASE_STEPS


def sqnr_db(reference, measured):
    error = np.sum(np.abs(reference - measured) ** 2)
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / max(error, 1e-300))

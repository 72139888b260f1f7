import numpy as np
from scipy import signal

from . import lte

PSS_EDGE_HZ = 31 * lte.SUBCARRIER_HZ + 30_000
ALIAS_REJECTION_DB = 60.0
BAND_TAPS = 31
BAND_EDGE_HZ = 600_000
BAND_BETA = 5.0


def halfband(taps, beta=6.0):
    if taps % 4 != 3:
        raise ValueError("a halfband needs 4k+3 taps")
    coefficients = signal.firwin(taps, 0.5, window=("kaiser", beta))
    centre = taps // 2
    coefficients[centre + 2::2] = 0.0
    coefficients[centre - 2::-2] = 0.0
    return coefficients / coefficients.sum()


def thirdband(taps, beta=6.0):
    coefficients = signal.firwin(taps, 1 / 3, window=("kaiser", beta))
    return coefficients / coefficients.sum()


def band(taps=BAND_TAPS, beta=BAND_BETA):
    """lowpass at the search rate that stops the data outside the centre 72 subcarriers"""
    coefficients = signal.firwin(taps, BAND_EDGE_HZ / (lte.SEARCH_RATE / 2), window=("kaiser", beta))
    return coefficients / coefficients.sum()


def band_noise_gain():
    """power that the band stage passes of white noise at the search rate"""
    return float(np.sum(band() ** 2))


def stages(bandwidth):
    """(factor, taps) per stage, first stage at the native rate"""
    code = lte.bw_code(bandwidth)
    plan = {
        0: [],
        1: [(2, halfband(19))],
        2: [(2, halfband(11)), (2, halfband(19))],
        3: [(2, halfband(11)), (2, halfband(11)), (2, halfband(19))],
        4: [(3, thirdband(21)), (2, halfband(11)), (2, halfband(19))],
        5: [(2, halfband(11)), (2, halfband(11)), (2, halfband(11)), (2, halfband(19))],
    }
    # every bandwidth with data outside the centre 72 subcarriers ends in the band stage
    return plan[code] + ([(1, band())] if code else [])


def decimate(samples, invalid, start_index, bandwidth):
    """zero-phase cascade: output j is aligned with native index j * R, R the total factor

    Returns (native indices, samples [antenna, j], invalid [j]); invalid is the OR over every
    filter span, so one bad native sample spoils all outputs that touch it.
    """
    samples = np.atleast_2d(samples)
    invalid = np.asarray(invalid, dtype=bool)
    index = start_index + np.arange(samples.shape[1])
    for factor, taps in stages(bandwidth):
        half = taps.size // 2
        filtered = np.stack([np.convolve(row, taps, mode="same") for row in samples])
        spoiled = np.convolve(invalid.astype(int), np.ones(taps.size, dtype=int), mode="same") > 0
        keep = (index % factor == 0)
        keep[:half] = False
        keep[index.size - half:] = False
        samples = filtered[:, keep]
        invalid = spoiled[keep]
        index = index[keep] // factor
    total = lte.Numerology(bandwidth).decimation
    return index * total, samples, invalid


def decimate_positions(samples, invalid, start_index, bandwidth):
    native, decimated, spoiled = decimate(samples, invalid, start_index, bandwidth)
    total = lte.Numerology(bandwidth).decimation
    return native // total, decimated, spoiled


def cascade_response(stage_list, native_rate, freqs_hz):
    response = np.ones(len(freqs_hz), dtype=complex)
    rate = native_rate
    for factor, taps in stage_list:
        _, h = signal.freqz(taps, worN=2 * np.pi * np.asarray(freqs_hz) / rate)
        response *= h * np.exp(1j * 2 * np.pi * np.asarray(freqs_hz) / rate * (taps.size // 2))
        rate /= factor
    return response


def response_figures(stage_list, native_rate):
    """passband ripple over the pss band and the worst alias landing in it, both in dB"""
    pass_freqs = np.linspace(-PSS_EDGE_HZ, PSS_EDGE_HZ, 201)
    passband = np.abs(cascade_response(stage_list, native_rate, pass_freqs))
    ripple = 20 * np.log10(passband.max() / passband.min())

    worst = 0.0
    output_rate = lte.SEARCH_RATE
    for image in range(1, int(native_rate // output_rate) + 1):
        for sign in (-1, 1):
            centre = sign * image * output_rate
            freqs = centre + pass_freqs
            freqs = freqs[np.abs(freqs) <= native_rate / 2]
            if freqs.size:
                worst = max(worst, np.abs(cascade_response(stage_list, native_rate, freqs)).max())
    rejection = -20 * np.log10(max(worst, 1e-12))
    return {"ripple_db": float(ripple), "alias_rejection_db": float(rejection),
            "dc_gain": float(np.abs(cascade_response(stage_list, native_rate, [0.0])[0]))}


def compare_response(design_stages, bandwidth, ripple_tolerance_db=0.5, rejection_margin_db=10.0):
    """checks another implementation's stages against this model's response figures"""
    num = lte.Numerology(bandwidth)
    ours = response_figures(stages(bandwidth), num.fs)
    theirs = response_figures(design_stages, num.fs)
    pass_freqs = np.linspace(-PSS_EDGE_HZ, PSS_EDGE_HZ, 201)
    difference = 20 * np.log10(np.abs(cascade_response(design_stages, num.fs, pass_freqs))
                               / np.abs(cascade_response(stages(bandwidth), num.fs, pass_freqs)))
    ok = (np.abs(difference).max() <= ripple_tolerance_db
          and theirs["alias_rejection_db"] >= ours["alias_rejection_db"] - rejection_margin_db)
    return ok, {"model": ours, "design": theirs, "passband_difference_db": float(np.abs(difference).max())}

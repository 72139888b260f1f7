import functools

import numpy as np

from . import lte

DB_STEPS = 2560.0
DB_MIN = -32768
DIFFERENCE_GAIN = 1.5
SIGNAL_FLOOR = 1 / 64
LEAD_STEP_DB = 0.25
LEAD_ENTRIES = 65


class EstimatorParams:
    """defaults are the reset values of FIRSTPATH_CFG and NOISE_CFG"""

    def __init__(self, peak_fraction=32 / 256, noise_multiple=64 / 16, spread_multiple=32 / 16,
                 pre_taps=None, post_taps=None):
        self.peak_fraction = peak_fraction
        self.noise_multiple = noise_multiple
        self.spread_multiple = spread_multiple
        self.pre_taps = pre_taps
        self.post_taps = post_taps

    def window(self, num):
        """signed taps searched for the first path: the taps outside the noise region"""
        pre = num.cir_points // 8 if self.pre_taps is None else self.pre_taps
        post = num.cir_points // 2 - 1 if self.post_taps is None else self.post_taps
        return pre, post


def db_code(value):
    if value <= 0:
        return DB_MIN
    return int(np.clip(np.round(DB_STEPS * np.log10(value)), DB_MIN + 1, 32767))


def k_to_re(num, k):
    k = np.asarray(k, dtype=float)
    half = num.num_subcarriers // 2
    return np.where(k < 0, k + half, np.where(k > 0, k + half - 1, half - 0.5))


def ls_pilots(spectrum, num, cell_id, slot, symbol, port, codes):
    references = num.reference_symbols()
    k = lte.crs_positions(num, cell_id, symbol, port)
    pilots = lte.pilot_values(codes, num, slot, references.index(symbol), port)
    values = spectrum[k + num.n_fft // 2] * np.conj(pilots) / np.abs(pilots) ** 2
    return k, values


def interpolation_points(num, k_known, k_wanted):
    order = np.argsort(k_known)
    return order, k_to_re(num, np.asarray(k_known)[order]), k_to_re(num, k_wanted)


def interpolate(num, k_known, values, k_wanted, points=None):
    order, x, target = interpolation_points(num, k_known, k_wanted) if points is None else points
    values = np.asarray(values)[order]
    return np.interp(target, x, values.real) + 1j * np.interp(target, x, values.imag)


def grid_subcarriers(num):
    q = np.arange(-num.cir_points // 2, num.cir_points // 2)
    k = q * num.cir_step
    occupied = np.abs(k) <= num.num_subcarriers // 2
    return q, k, occupied


@functools.lru_cache(maxsize=None)
def tap_noise_gain(bw, extended_cp, cell_mod6, port):
    """power of each tap t = 0..M-1 of one CIR per unit of white pilot noise

    Linear interpolation colours the noise, so taps near zero hold far more of it than the
    far taps; the profile is taken from the interpolation weights themselves.
    """
    num = lte.Numerology(bw, extended_cp)
    k_known = np.concatenate([lte.crs_positions(num, cell_mod6, symbol, port)
                              for symbol in num.reference_symbols()])
    q, k, occupied = grid_subcarriers(num)
    points = interpolation_points(num, k_known, k[occupied])
    weights = np.zeros((occupied.sum(), k_known.size))
    for column in range(k_known.size):
        unit = np.zeros(k_known.size)
        unit[column] = 1.0
        weights[:, column] = interpolate(num, k_known, unit, k[occupied], points).real
    taps = np.arange(num.cir_points)
    transform = np.exp(2j * np.pi * np.outer(taps, q[occupied]) / num.cir_points) / num.cir_points
    return np.sum(np.abs(transform @ weights) ** 2, axis=1)


@functools.lru_cache(maxsize=None)
def window_noise_gain(bw):
    """largest mean tap noise of the four CIRs in the search window, per unit of pilot noise

    The profile does not depend on the port, the prefix or v_shift, which only move the
    pilots by whole subcarriers, so the normal-prefix port-0 profile of v_shift 0 stands for all.
    """
    num = lte.Numerology(bw)
    pre, post = EstimatorParams().window(num)
    taps = np.arange(-pre, post + 1) % num.cir_points
    return float(np.max(tap_noise_gain(bw, False, 0, 0)[taps]))


def noise_region(num):
    """taps M/2 to 7M/8 - 1, the part of the CIR period outside the search window"""
    return np.arange(num.cir_points // 2, 7 * num.cir_points // 8)


@functools.lru_cache(maxsize=None)
def region_noise_gain(bw):
    """mean tap noise of the noise region per unit of pilot noise, port 0 standing for all"""
    num = lte.Numerology(bw)
    return float(np.mean(tap_noise_gain(bw, False, 0, 0)[noise_region(num)]))


def pilot_differences(num, k, values):
    """sum of |H(x) - (H(x - 6) + H(x + 6)) / 2|^2 over consecutive pilots of one symbol and port"""
    order = np.argsort(k_to_re(num, k))
    ordered = np.asarray(values)[order]
    difference = ordered[1:-1] - 0.5 * (ordered[:-2] + ordered[2:])
    return float(np.sum(np.abs(difference) ** 2)), difference.size


def cir(num, k_known, values):
    """taps t = 0..M-1 of the M-point grid with step D; tap t is t native samples after timing"""
    _, k, occupied = grid_subcarriers(num)
    grid = np.zeros(num.cir_points, dtype=complex)
    grid[occupied] = interpolate(num, k_known, values, k[occupied])
    return np.fft.ifft(np.fft.ifftshift(grid))


def single_path_cirs(num, delays):
    """cir() of a noise-free single path at each delay, port 0 pilots of both reference symbols"""
    k_known = np.concatenate([lte.crs_positions(num, 0, symbol, 0) for symbol in num.reference_symbols()])
    _, k, occupied = grid_subcarriers(num)
    points = interpolation_points(num, k_known, k[occupied])
    grid = np.zeros((len(delays), num.cir_points), dtype=complex)
    for row, delay in enumerate(delays):
        grid[row, occupied] = interpolate(num, k_known, np.exp(-2j * np.pi * k_known * delay / num.n_fft), k[occupied],
                                          points)
    return np.fft.ifft(np.fft.ifftshift(grid, axes=1), axis=1)


def signed_tap(t, points):
    return np.where(t >= points // 2, t - points, t)


def three_tap_offset(pdp, centre):
    points = pdp.size
    left, middle, right = pdp[(centre - 1) % points], pdp[centre % points], pdp[(centre + 1) % points]
    curvature = left - 2 * middle + right
    if curvature >= 0:
        return 0.0
    return float(np.clip(0.5 * (left - right) / curvature, -0.5, 0.5))


@functools.lru_cache(maxsize=None)
def bias_table(bw, entries=65):
    """correction to add to the raw three-tap offset, sampled on raw offsets -0.5..0.5"""
    true = np.linspace(-0.5, 0.5, 401)
    raw = np.array([three_tap_offset(np.abs(taps) ** 2, 0) for taps in single_path_cirs(lte.Numerology(bw), true)])
    grid = np.linspace(-0.5, 0.5, entries)
    return grid, np.interp(grid, raw, true) - grid


def correct_bias(bw, offset):
    grid, correction = bias_table(bw)
    return offset + float(np.interp(offset, grid, correction))


@functools.lru_cache(maxsize=None)
def lead_table(bw):
    """tap offset of a single path against the leading-edge ratio C / L in dB

    Entry i holds the offset for a ratio of i x LEAD_STEP_DB, made from a noise-free single path
    through the same interpolation and CIR as the bias table.
    """
    true = np.linspace(-0.5, 0.5, 401)
    ratio = []
    for taps in single_path_cirs(lte.Numerology(bw), true):
        pdp = np.abs(taps) ** 2
        ratio.append(10 * np.log10(pdp[0] / pdp[-1]))
    grid = np.arange(LEAD_ENTRIES) * LEAD_STEP_DB
    return grid, np.interp(grid, np.array(ratio), true)


def lead_offset(bw, left, centre):
    """offset of the first path from the leading edge alone, which a later path barely reaches"""
    grid, offsets = lead_table(bw)
    if left <= 0:
        return 0.5
    return float(np.interp(10 * np.log10(centre / left), grid, offsets))


def first_path(num, pdp, noise, params):
    """noise is the expected noise of a search-window tap of the PDP"""
    pre, post = params.window(num)
    points = num.cir_points
    window = np.arange(-pre, post + 1)
    values = pdp[window % points]
    threshold = max(params.peak_fraction * values.max(), params.noise_multiple * noise)
    strongest = int(np.argmax(values))
    above = np.flatnonzero(values[:strongest + 1] > threshold)
    if above.size == 0:
        return None
    position = int(above[0])
    while position + 1 < values.size and values[position + 1] > values[position]:
        position += 1
    tap = int(window[position])
    raw = three_tap_offset(pdp, tap)
    centred = correct_bias(num.bw, raw)
    lead = lead_offset(num.bw, pdp[(tap - 1) % points], pdp[tap % points])
    return {"tap": tap, "raw": raw, "centred": centred, "lead": lead,
            "timing": tap + min(centred, lead), "threshold": threshold}


def delay_spread(num, pdp, noise, params):
    pre, post = params.window(num)
    window = np.arange(-pre, post + 1)
    values = pdp[window % num.cir_points]
    threshold = params.spread_multiple * noise
    used = values > threshold
    if not used.any():
        return 0.0
    weights = values[used] - threshold
    taps = window[used]
    mean = np.sum(weights * taps) / weights.sum()
    return float(np.sqrt(np.sum(weights * (taps - mean) ** 2) / weights.sum()))


def measure_slot(num, cell_id, slot, spectra, codes, params):
    """spectra[reference][antenna] logical spectra of one slot's reference symbols"""
    references = num.reference_symbols()
    pilot_power = []
    pdp = np.zeros(num.cir_points)
    difference_sum = 0.0
    difference_count = 0
    ls = {}
    for antenna in range(2):
        for port in range(2):
            k_all, h_all = [], []
            for reference, symbol in enumerate(references):
                k, values = ls_pilots(spectra[reference][antenna], num, cell_id, slot, symbol, port, codes)
                ls[(reference, antenna, port)] = (k, values)
                k_all.append(k)
                h_all.append(values)
                pilot_power.append(np.mean(np.abs(values) ** 2))
                total, count = pilot_differences(num, k, values)
                difference_sum += total
                difference_count += count
            taps = cir(num, np.concatenate(k_all), np.concatenate(h_all))
            pdp += np.abs(taps) ** 2 / 4

    # A late path leaks into the second difference and strong paths leak sidelobes into the
    # noise region, so the smaller of the two is taken.
    difference_noise = difference_sum / (DIFFERENCE_GAIN * difference_count)
    region_noise = float(np.mean(pdp[noise_region(num)])) / region_noise_gain(num.bw)
    noise = min(difference_noise, region_noise)
    received = float(np.mean(pilot_power))
    power = max(received - noise, SIGNAL_FLOOR * received)
    noise_tap = noise * window_noise_gain(num.bw)
    path = first_path(num, pdp, noise_tap, params)
    spread = delay_spread(num, pdp, noise_tap, params)
    return {"pdp": pdp, "noise_tap": noise_tap, "noise": noise, "difference_noise": difference_noise,
            "region_noise": region_noise, "power": power, "received": received,
            "rs_power_db": db_code(power), "noise_db": db_code(noise),
            "sinr_db": db_code(power) - db_code(noise), "first_path": path,
            "delay_spread": spread, "ls": ls}

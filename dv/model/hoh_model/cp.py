import numpy as np


def cp_ml(samples, first_index, useful_starts, n_fft, cp_len, offsets, rho=1.0):
    """van de Beek ML statistic averaged over symbols

    useful_starts are the expected FFT starts (native indices) of the symbols used and offsets
    the candidate shifts. For each shift d the correlation runs over the cp_len samples just
    before useful_start + d against the samples N later. Returns the best shift, the fractional
    offset in subcarriers and the per-shift terms.
    """
    offsets = np.asarray(offsets)
    gamma = np.zeros(offsets.size, dtype=complex)
    energy = np.zeros(offsets.size)
    for start in useful_starts:
        for column, shift in enumerate(offsets):
            begin = start + shift - cp_len - first_index
            head = samples[begin:begin + cp_len]
            tail = samples[begin + n_fft:begin + n_fft + cp_len]
            if begin < 0 or tail.size < cp_len:
                raise IndexError("cp window outside the record")
            gamma[column] += np.sum(head * np.conj(tail))
            energy[column] += 0.5 * np.sum(np.abs(head) ** 2 + np.abs(tail) ** 2)
    metric = np.abs(gamma) - rho * energy
    best = int(np.argmax(metric))
    residual = -np.angle(gamma[best]) / (2 * np.pi)
    return {"shift": int(offsets[best]), "residual": float(residual), "metric": metric,
            "gamma": gamma, "energy": energy}


def split_offset(total):
    """integer part by rounding half up, fraction in [-0.5, 0.5)"""
    ifo = int(np.floor(total + 0.5))
    return ifo, total - ifo

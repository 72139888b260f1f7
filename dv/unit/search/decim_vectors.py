#!/usr/bin/env python3
"""Tone list and expected gains of the search decimator, from a NumPy model of the cascade."""

import pathlib
import sys

import numpy as np

import gen_search_tables as tables

# bandwidth code, native rate in MHz, stages as (band, input spacing in native samples); band 0 is
# the band stage at the search rate
CHAINS = [
    (0, 1.92, []),
    (1, 3.84, [(2, 1), (0, 2)]),
    (2, 7.68, [(2, 1), (2, 2), (0, 4)]),
    (3, 15.36, [(2, 1), (2, 2), (2, 4), (0, 8)]),
    (4, 23.04, [(3, 1), (2, 3), (2, 6), (0, 12)]),
    (5, 30.72, [(2, 1), (2, 2), (2, 4), (2, 8), (0, 16)]),
]
PASS_EDGE_MHZ = 0.6
BAND_PASS_EDGE_MHZ = 0.5
BAND_STOP_EDGE_MHZ = 0.7
PASS_RIPPLE_DB = 0.05
STOP_REJECTION_DB = 50.0
BAND_REJECTION_DB = 40.0


def stage_taps(band):
    if band == 0:
        offsets, codes = tables.band_coefficients()
    elif band == 2:
        offsets, codes = tables.unique_coefficients(tables.HALFBAND_TAPS, 2, tables.HALFBAND_BETA)
    else:
        offsets, codes = tables.unique_coefficients(tables.THIRDBAND_TAPS, 3, tables.THIRDBAND_BETA)
    scale = 1 << tables.COEF_FRAC
    taps = {0: codes[0] / scale}
    for offset, code in zip(offsets[1:], codes[1:]):
        taps[offset] = taps[-offset] = code / scale / 2
    return taps


def cascade_gain(stages, frequency):
    """Zero-phase gain at a frequency in cycles per native sample."""
    gain = 1.0 + 0j
    for band, spacing in stages:
        taps = stage_taps(band)
        gain *= sum(h * np.exp(-2j * np.pi * frequency * spacing * k) for k, h in taps.items())
    return gain


def tone_list(rate, factor):
    out_rate = rate / factor
    if factor == 1:
        tones = [0.0, 0.1, -0.3, 0.45, -0.55, PASS_EDGE_MHZ]
        kinds = ["pass"] * len(tones)
    else:
        tones = [0.0, 0.1, -0.3, 0.45, -BAND_PASS_EDGE_MHZ, BAND_STOP_EDGE_MHZ, -0.8, 0.9]
        kinds = ["pass"] * 5 + ["band"] * 3
    for k in range(1, factor // 2 + 1):
        for offset in (-0.5, 0.2):
            f = k * out_rate + offset
            if f < rate / 2:
                tones.append(f)
                kinds.append("stop")
                tones.append(-f)
                kinds.append("stop")
    return tones, kinds


def main():
    out = pathlib.Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    lines = []
    for code, rate, stages in CHAINS:
        factor = int(round(rate / 1.92))
        tones, kinds = tone_list(rate, factor)
        for f_mhz, kind in zip(tones, kinds):
            frequency = f_mhz / rate
            gain = cascade_gain(stages, frequency)
            magnitude_db = 20 * np.log10(max(abs(gain), 1e-12))
            if kind == "pass":
                assert abs(magnitude_db) <= PASS_RIPPLE_DB, (code, f_mhz, magnitude_db)
            elif kind == "band":
                assert magnitude_db <= -BAND_REJECTION_DB, (code, f_mhz, magnitude_db)
            else:
                assert magnitude_db <= -STOP_REJECTION_DB, (code, f_mhz, magnitude_db)
            kind_code = {"stop": 0, "pass": 1, "band": 2}[kind]
            lines.append(f"{code} {kind_code} {frequency:.12f} {gain.real:.9f} {gain.imag:.9f}\n")
    (out / "decim_tones.txt").write_text(f"{len(lines)}\n" + "".join(lines))


if __name__ == "__main__":
    main()

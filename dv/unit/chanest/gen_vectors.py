#!/usr/bin/env python3
"""Write pilot elements, pilot tables and expected measurements for the channel estimator test."""

import argparse
import math
import pathlib

import numpy as np

from hoh_model import chanest, loops, lte

ANGLE_STEPS = 65536
MANTISSA_MAX = 16000


class Case:
    def __init__(self, bw, slots, snr_db=None, seed=1, paths=((0.0, 0.0),), delays=None,
                 offset=0.0, mask=None, invalid=(), dropped=(), stale=(), reset_after=None,
                 soft_reset_after=None, snapshot=False, thresholds=(16, 64, 32), planted=False,
                 amplitude=2000.0, reseed_before=None):
        self.bw = bw
        self.slots = slots
        self.snr_db = snr_db
        self.seed = seed
        self.paths = paths
        self.delays = delays
        self.offset = offset
        self.mask = mask
        self.invalid = set(invalid)
        self.dropped = set(dropped)
        self.stale = set(stale)
        self.reset_after = reset_after
        self.soft_reset_after = soft_reset_after
        self.snapshot = snapshot
        self.thresholds = thresholds
        self.planted = planted
        self.amplitude = amplitude
        self.reseed_before = reseed_before


def full_scale_amplitude(bw):
    """pilot magnitude at which a full-scale window puts all its energy on the pilots of both ports"""
    num = lte.Numerology(bw)
    return math.sqrt(2.0 ** 31 * num.n_fft / (4 * num.n_rb))


CASES = {
    "first_path": Case(5, 8, delays=[0.0, 0.11, 0.25, -0.3, 0.43, 1.6, -2.37, 3.05]),
    "three_path": Case(5, 6, snr_db=None, paths=((0.0, -3.0), (4.3, 0.0), (9.6, -6.0)),
                       delays=[0.2, -0.4, 0.0, 0.35, 1.1, -0.15]),
    "accuracy": Case(5, 8, snr_db=10.0, seed=3, paths=((0.0, -3.0), (3.4, 0.0), (7.1, -6.0))),
    "narrow": Case(0, 8, snr_db=15.0, seed=5, paths=((0.0, 0.0), (1.7, -4.0))),
    "fll": Case(3, 8, snr_db=20.0, seed=7, offset=0.012),
    "dr5_stale_pairs": Case(3, 12, snr_db=25.0, seed=9, offset=0.012, mask=0b0000110011,
                            invalid={(9, 1, 0)}, dropped={(2, 0, 1)}),
    "sr1_invalid_release": Case(2, 6, snr_db=20.0, seed=11, invalid={(2, 1, 0), (4, 0, 1)}),
    "gen_discard": Case(2, 6, snr_db=20.0, seed=13, stale={2, 3}),
    "reset_mid": Case(2, 7, snr_db=20.0, seed=15, reset_after=2, soft_reset_after=4),
    "snapshot": Case(3, 3, snr_db=30.0, seed=17, paths=((0.0, 0.0), (5.2, -3.0)), snapshot=True),
    "noise_edge": Case(5, 4, snr_db=25.0, seed=19, delays=[0.4, 0.4, -0.45, 0.3]),
    "low_snr": Case(0, 8, snr_db=0.0, seed=21, thresholds=(32, 64, 32)),
    "late_path": Case(3, 8, snr_db=10.0, seed=23, paths=((0.0, 0.0), (46.0, -3.0)), planted=True),
    "full_scale_1m4": Case(0, 4, snr_db=30.0, seed=25, amplitude=full_scale_amplitude(0)),
    "full_scale_20m": Case(5, 4, snr_db=30.0, seed=27, amplitude=full_scale_amplitude(5)),
    "wide_15m": Case(4, 4, snr_db=20.0, seed=33),
    "drop_table": Case(2, 4, snr_db=20.0, seed=29),
    "pdp_late_clear": Case(0, 2, snr_db=20.0, seed=31),
    "store_stale_drop": Case(2, 4, snr_db=20.0, seed=31, reseed_before=2),
}


def channel(num, paths, delay, k, antenna, port, rng_phases):
    response = np.zeros(k.size, dtype=complex)
    for index, (path_delay, power_db) in enumerate(paths):
        gain = 10 ** (power_db / 20) * rng_phases[index, antenna, port]
        response += gain * np.exp(-2j * np.pi * k * (delay + path_delay) / num.n_fft)
    return response


def quantize(values, n_fft):
    """block-floating elements as the post-fft unit gives them, value = mantissa * 2^exponent"""
    scaled = values * math.sqrt(n_fft)
    peak = max(np.max(np.abs(scaled.real)), np.max(np.abs(scaled.imag)), 1e-30)
    exponent = math.ceil(math.log2(peak / MANTISSA_MAX))
    mantissa = np.round(scaled / 2.0 ** exponent)
    quantized = mantissa * 2.0 ** exponent / math.sqrt(n_fft)
    return mantissa.real.astype(int), mantissa.imag.astype(int), exponent, quantized


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    case = CASES[args.case]
    rng = np.random.default_rng(case.seed)

    num = lte.Numerology(case.bw)
    cell_id = int(rng.integers(0, 504))
    codes = lte.random_pilot_codes(rng)
    words = lte.pack_pilot_words(codes)
    references = num.reference_symbols()
    params = chanest.EstimatorParams(peak_fraction=case.thresholds[0] / 256,
                                     noise_multiple=case.thresholds[1] / 16,
                                     spread_multiple=case.thresholds[2] / 16)
    total_power = sum(10 ** (power / 10) for _, power in case.paths)
    paths = [(delay, power - 10 * math.log10(total_power)) for delay, power in case.paths]
    phases = np.exp(2j * np.pi * rng.random((len(paths), 2, 2)))
    amplitude = case.amplitude
    noise_sigma = 0.0 if case.snr_db is None else amplitude * 10 ** (-case.snr_db / 20)

    lines = [f"cfg {case.bw} {cell_id} {case.thresholds[0]} {case.thresholds[1]} {case.thresholds[2]} "
             f"{int(case.snr_db is None and len(case.paths) == 1)}"]
    lines += [f"p {index} {int(word):08x}" for index, word in enumerate(words)]
    if case.planted:
        lines.append(f"n {chanest.db_code(noise_sigma ** 2)}")

    pairs = loops.FllPairs()
    snapshot_written = False
    start_index = 1000
    for slot in range(case.slots):
        delay = case.delays[slot] if case.delays else 0.0
        subframe = slot // 2
        if case.mask is not None and not case.mask >> (subframe % 10) & 1:
            pairs.make_stale()
            continue
        spectra = []
        slot_pairs = []
        bad = False
        dropped = False
        stale = slot in case.stale
        # a reset lands during the first reference symbol of the slot after the marker
        disturbed = slot - 1 in (case.reset_after, case.soft_reset_after)
        if case.reset_after == slot - 1:
            lines.append("r hard")
        if case.soft_reset_after == slot - 1:
            lines.append("r soft")
        # The cell is dropped and seeded again before this slot, and a late drop report of the
        # old generation's symbol-0 window follows the new generation's symbol-0 windows.
        reseeded = slot == case.reseed_before
        if reseeded:
            lines.append("r reseed")
            pairs.make_stale()
        for reference, symbol in enumerate(references):
            useful = start_index + num.useful_start(slot, symbol)
            symbol_spectra = []
            symbol_bad = False
            ls = {}
            for antenna in range(2):
                spectrum = np.zeros(num.n_fft, dtype=complex)
                for port in range(2):
                    k = lte.crs_positions(num, cell_id, symbol, port)
                    pilots = lte.pilot_values(codes, num, slot, reference, port)
                    response = channel(num, paths, delay, k, antenna, port, phases)
                    rotation = np.exp(2j * np.pi * case.offset * useful / num.n_fft)
                    noise = noise_sigma / math.sqrt(2) * (rng.standard_normal(k.size)
                                                          + 1j * rng.standard_normal(k.size))
                    spectrum[k + num.n_fft // 2] = amplitude * response * pilots * rotation + noise
                flags = (slot, reference, antenna)
                mask_k = np.concatenate([lte.crs_positions(num, cell_id, symbol, port) for port in range(2)])
                re_part, im_part, exponent, quantized = quantize(spectrum[mask_k + num.n_fft // 2], num.n_fft)
                spectrum[:] = 0
                spectrum[mask_k + num.n_fft // 2] = quantized
                invalid = flags in case.invalid
                drop = flags in case.dropped
                symbol_bad |= invalid or drop
                dropped |= drop
                ports = [0] * k.size + [1] * k.size
                lines.append(f"j {slot} {symbol} {antenna} {useful} {exponent} {int(invalid)} "
                             f"{int(drop)} {int(stale)}")
                for index, kk in enumerate(mask_k):
                    lines.append(f"e {int(kk)} {ports[index]} {re_part[index]} {im_part[index]}")
                symbol_spectra.append(spectrum)
                for port in range(2):
                    ls[(antenna, port)] = chanest.ls_pilots(spectrum, num, cell_id, slot, symbol, port, codes)
            if reseeded and reference == 0:
                lines.append(f"j {slot} {symbol} 0 {useful} 0 0 1 1")
            bad |= symbol_bad
            spectra.append(symbol_spectra)
            if stale:
                continue
            if disturbed and reference == 0:
                symbol_bad = True
            pair = pairs.update(num, slot * num.symbols_per_slot + symbol, useful, not symbol_bad, ls)
            if pair is not None:
                slot_pairs.append(pair)
        if stale:
            lines.append(f"x {slot} stale")
            continue
        if disturbed:
            lines.append(f"x {slot} disturbed")
            continue
        meas = chanest.measure_slot(num, cell_id, slot, spectra, codes, params)
        path = meas["first_path"]
        measured = not bad and path is not None
        timing = round(path["timing"] * 256) if measured else 0
        freq_valid = measured and bool(slot_pairs)
        if freq_valid:
            statistic = sum(pair[0] for pair in slot_pairs)
            span = float(np.mean([pair[1] for pair in slot_pairs]))
            angle = round(np.angle(statistic) / (2 * np.pi) * ANGLE_STEPS)
            span_units = round(span * 128 / num.n_fft)
        else:
            angle, span_units = 0, 0
        truth = round((delay + paths[0][0]) * 4096)
        lines.append(
            f"x {slot} {int(measured)} {int(bad)} {int(dropped)} {timing} "
            f"{meas['rs_power_db'] if not bad else -32768} {meas['noise_db'] if not bad else -32768} "
            f"{meas['sinr_db'] if not bad else 0} {round(meas['delay_spread'] * 256) if not bad else 0} "
            f"{int(freq_valid)} {angle} {span_units} {truth} "
            f"{int(slot in (case.reset_after, case.soft_reset_after))}")
        if not bad:
            q, k_grid, occupied = chanest.grid_subcarriers(num)
            for antenna in range(2):
                for port in range(2):
                    k_all = np.concatenate([meas["ls"][(reference, antenna, port)][0] for reference in range(2)])
                    h_all = np.concatenate([meas["ls"][(reference, antenna, port)][1] for reference in range(2)])
                    grid = chanest.interpolate(num, k_all, h_all, k_grid[occupied])
                    for index, value in zip(q[occupied], grid):
                        lines.append(f"g {slot} {antenna} {port} {int(index) % num.cir_points} "
                                     f"{value.real:.4f} {value.imag:.4f}")
        if case.snapshot and measured and not snapshot_written:
            snapshot_written = True
            first = int(math.floor(path["timing"])) - 8
            for antenna in range(2):
                for port in range(2):
                    k_all = np.concatenate([meas["ls"][(reference, antenna, port)][0] for reference in range(2)])
                    h_all = np.concatenate([meas["ls"][(reference, antenna, port)][1] for reference in range(2)])
                    taps = chanest.cir(num, k_all, h_all)
                    for tap, value in enumerate(taps):
                        lines.append(f"s {2 * antenna + port} {tap} {value.real:.6f} {value.imag:.6f}")
            lines.append(f"f {first} {slot}")
    lines.append("end")
    pathlib.Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Table words, element jobs and expected results for the SSS detector testbench.

Elements are quantized to 16-bit mantissas with a block exponent per job, as the post-FFT unit
delivers them, and only the labels it delivers are kept (SSS k = -32..32 and PSS k = -31..31,
never k = 0). Expected results come from the reference model's PSS check and 336-candidate
detection (dv/model/hoh_model/sss.py) run on exactly those elements. The PSS channel
estimate is the model's joint or element-wise one, as the request asks. The DR2 and sector cases
build their waveforms with the model's generator and standard SSS.
"""
import argparse

import numpy as np

from hoh_model import confirm, ingress, lte, sss, waveform

N_FFT = 128
HALF = N_FFT // 2
CHECK_MARGIN = 26
# reset SSS_THRESHOLD, the confidence that confirms a cell
CONFIRM_FLOOR = confirm.SSS_THRESHOLD


def quantize(values, rng, headroom=None):
    """16-bit mantissas and the block exponent that the FFT would give"""
    peak = max(np.max(np.abs(values.real)), np.max(np.abs(values.imag)), 1e-30)
    spare = int(rng.integers(0, 3)) if headroom is None else headroom
    exponent = int(np.ceil(np.log2(peak / (32767 / 2 ** spare))))
    exponent = min(max(exponent, -32), 31)
    scale = 2.0 ** -exponent
    re = np.clip(np.round(values.real * scale), -32768, 32767).astype(int)
    im = np.clip(np.round(values.imag * scale), -32768, 32767).astype(int)
    return re, im, exponent


def held_labels(kind):
    limit = 32 if kind == "sss" else 31
    return np.concatenate((np.arange(-limit, 0), np.arange(1, limit + 1)))


class Job:
    def __init__(self, kind, position, antenna, labels, re, im, exponent, invalid=False):
        self.kind, self.position, self.antenna = kind, position, antenna
        self.labels, self.re, self.im, self.exponent, self.invalid = labels, re, im, exponent, invalid

    def spectrum(self):
        spectrum = np.zeros(N_FFT, dtype=complex)
        spectrum[self.labels + HALF] = (self.re + 1j * self.im) * 2.0 ** self.exponent
        return spectrum

    def lines(self):
        values = " ".join(f"{r} {i}" for r, i in zip(self.re, self.im))
        kind = 0 if self.kind == "sss" else 1
        return [f"J {kind} {self.position} {self.antenna} {self.exponent} {int(self.invalid)}",
                f"V {values}"]


def reference(jobs, positions, root, table, signs, joint):
    pss_spectra = [None, None]
    sss_spectra = [[None, None] for _ in range(4)]
    invalid = [False] * 4
    for job in jobs:
        if job.kind == "pss":
            pss_spectra[job.antenna] = job.spectrum()
        else:
            sss_spectra[job.position][job.antenna] = job.spectrum()
            invalid[job.position] |= job.invalid
    shift, channel, _ = sss.pss_check(pss_spectra, root, joint=bool(joint))
    usable = [sss_spectra[p] if (positions >> p & 1 and not invalid[p]) else None for p in range(4)]
    if all(spectra is None for spectra in usable):
        return None, shift
    return sss.detect(usable, channel, shift, root, table, signs), shift


def table_lines(table, signs):
    lines = []
    for index, row in enumerate(table):
        low, high = lte.pack_sequence_words(row)
        lines.append(f"T 0 {index} {low:x} {high:x}")
    for index, row in enumerate(signs):
        low, high = lte.pack_sequence_words(row)
        lines.append(f"T 1 {index} {low:x} {high:x}")
    return lines


def synthetic_jobs(rng, root, table, signs, candidate, position, shift, positions, snr_db, noise_only=False):
    """flat-ish two-path channel per antenna, the root's PSS and the candidate's SSS"""
    noise = 10 ** (-snr_db / 20) / np.sqrt(2)
    subcarriers = lte.sync_subcarriers()
    pss_reference = lte.pss_sequence(lte.PSS_ROOTS[root])
    sequence = table[candidate] * signs[root]
    jobs = []
    channels = []
    for antenna in range(2):
        gains = (rng.normal(size=2) + 1j * rng.normal(size=2)) / np.sqrt(2)
        delay = rng.uniform(0, 3)
        channels.append(gains[0] + gains[1] * np.exp(-2j * np.pi * subcarriers * delay / N_FFT))
    common = np.exp(2j * np.pi * rng.uniform())
    order = []
    for p in range(4):
        if positions >> p & 1:
            order.append(p)
    rng.shuffle(order)
    for p in order:
        for antenna in rng.permutation(2):
            labels = held_labels("sss")
            values = noise * (rng.normal(size=labels.size) + 1j * rng.normal(size=labels.size))
            if p == position and not noise_only:
                for n, k in enumerate(subcarriers):
                    where = np.nonzero(labels == k + shift)[0]
                    if where.size:
                        values[where[0]] += channels[antenna][n] * sequence[n] * common
            re, im, exponent = quantize(values, rng)
            jobs.append(Job("sss", p, antenna, labels, re, im, exponent))
    for antenna in rng.permutation(2):
        labels = held_labels("pss")
        values = noise * (rng.normal(size=labels.size) + 1j * rng.normal(size=labels.size))
        if not noise_only:
            for n, k in enumerate(subcarriers):
                where = np.nonzero(labels == k + shift)[0]
                if where.size:
                    values[where[0]] += channels[antenna][n] * pss_reference[n]
        re, im, exponent = quantize(values, rng)
        jobs.append(Job("pss", 0, antenna, labels, re, im, exponent))
    return jobs


def detection_lines(jobs, request, result, shift, truth=None, check=None, floor=-1):
    carrier, entry, gen, root, ifo, positions, joint = request
    lines = [f"Q {carrier} {entry} {gen} {root} {ifo} {positions} {joint}"]
    for job in jobs:
        lines.extend(job.lines())
    if result is None:
        lines.append(f"E 0 0 0 0 0 {ifo + shift} 0 0 -1 -1")
        return lines
    if check is None:
        check = result["confidence"] >= CHECK_MARGIN
    lines.append(f"E 1 {result['group']} {result['half_frame']} {int(result['tdd'])} "
                 f"{int(result['extended_cp'])} {ifo + shift} {result['confidence']} {int(check)} "
                 f"{-1 if truth is None else truth} {-1 if truth is None else floor}")
    return lines


def random_case(args, rng, count, noise_only=False, reset=False):
    table, signs = lte.random_sss_tables(rng)
    lines = table_lines(table, signs)
    candidates = rng.permutation(336)[:count] if count < 336 else np.arange(336)
    for number, candidate in enumerate(candidates):
        root = number % 3
        position = int(rng.integers(0, 4))
        positions = 15 if number % 4 else int(rng.integers(1, 16)) | (1 << position)
        shift = int(rng.integers(-1, 2))
        ifo = int(rng.integers(-6, 7))
        joint = int(number % 5 != 4) if not noise_only else number % 2
        carrier = int(rng.integers(0, 2))
        entry = int(rng.integers(0, 8))
        gen = int(rng.integers(0, 16))
        snr = float(rng.uniform(0, 12)) if not noise_only else 0.0
        jobs = synthetic_jobs(rng, root, table, signs, int(candidate), position, shift, positions, snr,
                              noise_only)
        if reset and number % 4 == 1:
            # a detection cut by a reset, a stale generation or a soft reset
            cut = ["R", f"G {carrier} {entry} {(gen + 1) % 16}", f"S {carrier}"][number // 4 % 3]
            lines.append(f"Q {carrier} {entry} {gen} {root} {ifo} {positions} {joint}")
            for job in jobs[:len(jobs) // 2]:
                lines.extend(job.lines())
            lines.append(cut)
            if cut.startswith("G"):
                gen = (gen + 1) % 16
        result, found = reference(jobs, positions, root, table, signs, joint)
        lines.extend(detection_lines(jobs, (carrier, entry, gen, root, ifo, positions, joint), result, found,
                                     check=None))
    return lines


def site_lines(rng, bandwidth, seed, cells, timing, offset, truth_sectors, modes=(0, 1), late=0.0, floor=-1):
    """one detection per planted root and channel estimate on waveforms of the model's generator,
    with the windows placed late samples after the planted timing; a planted identity must reach
    the floor confidence, where one is given"""
    table, signs = lte.standard_sss_tables()
    num = lte.Numerology(bandwidth)
    pss_at, _ = lte.sync_positions(num, False)
    pss_start = timing + late + num.useful_start(*pss_at[0])
    scenario = {"seed": seed, "sss_mode": "standard",
                "carriers": [{"bandwidth": bandwidth, "frames": 1, "snr_db": 10.0, "cells": cells}]}
    streams, _, _ = waveform.generate(scenario)
    captures = [ingress.from_generated(stream, 0) for stream in streams[:2]]
    backoff = num.cp[-1] // 2
    symbols = {"pss": confirm.symbol_spectra(captures, num, pss_start, offset, backoff)}
    for position, (tdd, extended) in enumerate(sss.POSITIONS):
        position_num = lte.Numerology(bandwidth, extended)
        start = sss.sss_window_start(position_num, pss_start, tdd)
        symbols[position] = confirm.symbol_spectra(captures, num, start, offset, backoff)
    ifo = int(np.floor(offset + 0.5))
    half = num.n_fft // 2
    lines = []
    for sector in sorted({cell["cell_id"] % 3 for cell in cells}):
        planted = next(cell["cell_id"] for cell in cells if cell["cell_id"] % 3 == sector)
        for joint in modes:
            jobs = []
            for key, spectra in symbols.items():
                kind = "pss" if key == "pss" else "sss"
                labels = held_labels(kind)
                for antenna, spectrum in enumerate(spectra):
                    # the FFT block exponent comes from every bin, the job holds the central ones
                    re, im, exponent = quantize(spectrum, rng, headroom=0)
                    jobs.append(Job(kind, 0 if kind == "pss" else key, antenna, labels,
                                    re[labels + half], im[labels + half], exponent))
            result, found = reference(jobs, 15, sector, table, signs, joint)
            truth = planted // 3 if joint and sector in truth_sectors else None
            lines.extend(detection_lines(jobs, (0, sector, 3, sector, ifo, 15, joint), result, found, truth=truth,
                                         floor=floor))
            model_group = result["group"] if result else None
            lines.append(f"# {bandwidth} MHz cells {[cell['cell_id'] for cell in cells]} late {late} sector {sector} "
                         f"joint {joint} reference group {model_group} "
                         f"confidence {result['confidence'] if result else 0}")
    return lines


def dr2_case(args, rng):
    table, signs = lte.standard_sss_tables()
    lines = table_lines(table, signs)
    group = 55
    for sectors in [[sector] for sector in range(3)] + [[0, 1, 2]]:
        cells = [{"cell_id": 3 * group + sector, "timing": 1500.4, "freq_offset": 0.2} for sector in sectors]
        lines.extend(site_lines(rng, "1.4", args.seed, cells, 1500.4, 0.2, truth_sectors=sectors))
    return lines


def sectors_case(args, rng):
    """three aligned sectors of one site at 1.4 and 20 MHz, also with the windows placed late as a
    CP timing error would place them, and the cases that must still confirm"""
    table, signs = lte.standard_sss_tables()
    lines = table_lines(table, signs)
    timing, offset = 1500.4, -0.3
    for trial, (bandwidth, late) in enumerate((("1.4", 0.0), ("1.4", 1.0), ("20", 0.0), ("20", 16.0))):
        group = int(rng.integers(0, 168))
        cells = [{"cell_id": 3 * group + sector, "timing": timing, "freq_offset": offset} for sector in range(3)]
        lines.extend(site_lines(rng, bandwidth, args.seed + trial, cells, timing, offset, truth_sectors=(0, 1, 2),
                                late=late))

    # a lone cell, two cells on one root 6 dB apart (three 30.72 Msps samples at 20 MHz), unequal sectors
    group = int(rng.integers(0, 168))
    single = [{"cell_id": 3 * group + 1, "timing": timing, "freq_offset": offset}]
    lines.extend(site_lines(rng, "1.4", args.seed, single, timing, offset, truth_sectors=(1,)))
    pair = [{"cell_id": 3 * group + 2, "timing": timing, "freq_offset": offset},
            {"cell_id": 3 * ((group + 40) % 168) + 2, "timing": timing + 3.0, "freq_offset": offset,
             "power_db": -6.0}]
    lines.extend(site_lines(rng, "20", args.seed, pair, timing, offset, truth_sectors=(2,), modes=(1,)))
    unequal = [{"cell_id": 3 * group + sector, "timing": timing, "freq_offset": offset, "power_db": -3.0 * sector}
               for sector in range(3)]
    lines.extend(site_lines(rng, "1.4", args.seed, unequal, timing, offset, truth_sectors=(0,), modes=(1,)))
    return lines


def sectors_late_case(args, rng):
    """three aligned sectors at 1.4 MHz with the windows placed up to 3.5 samples off the planted
    timing, as the CP average's error places them, each confirmed by the joint estimate"""
    table, signs = lte.standard_sss_tables()
    lines = table_lines(table, signs)
    timing, offset = 1500.4, 0.2
    for trial, late in enumerate((-2.5, -1.5, 1.5, 2.5, 3.5)):
        group = int(rng.integers(0, 168))
        cells = [{"cell_id": 3 * group + sector, "timing": timing, "freq_offset": offset} for sector in range(3)]
        lines.extend(site_lines(rng, "1.4", args.seed + trial, cells, timing, offset, truth_sectors=(0, 1, 2),
                                modes=(1,), late=late, floor=CONFIRM_FLOOR))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    if args.case == "all_candidates":
        lines = random_case(args, rng, 336)
    elif args.case == "noise":
        lines = random_case(args, rng, 24, noise_only=True)
    elif args.case == "reset":
        lines = random_case(args, rng, 24, reset=True)
    elif args.case == "dr2_three_roots":
        lines = dr2_case(args, rng)
    elif args.case == "sectors":
        lines = sectors_case(args, rng)
    elif args.case == "sectors_late":
        lines = sectors_late_case(args, rng)
    else:
        raise SystemExit(f"unknown case {args.case}")
    lines.append("Z")
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()

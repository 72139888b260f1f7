#!/usr/bin/env python3
"""CP pairs and expected results for the CP correlator testbench.

The reference is a floating-point NumPy implementation of the ML timing metric of the thesis
"Long Term Evolution - Orthogonal Frequency Division Multiplexing Time and Frequency
Synchronization Techniques", section 4.4.1, with the averaging, job and prefix rules of
doc/cp_corr.rst. The result metric is computed apart in integers, from the pair terms rounded as
the fixed-point table of doc/cp_corr.rst gives them. It never uses the design.
"""
import argparse
import pathlib
import sys

import numpy as np

# bandwidth code: N, resource blocks
BANDWIDTHS = {0: (128, 6), 1: (256, 15), 2: (512, 25), 3: (1024, 50), 4: (1536, 75), 5: (2048, 100)}
NUM_CARRIERS = 2
ENTRIES = 8
# right shift of the pair terms, log2(N / 4) + 4 bits
TERM_SHIFT = {0: 9, 1: 10, 2: 11, 3: 12, 4: 13, 5: 13}
METRIC_MAX = 2 ** 24 - 1


def lengths(bw):
    n = BANDWIDTHS[bw][0]
    return n * 9 // 128, n // 4


# The three averages of a context: normal prefix aligned for a TDD cell, normal prefix aligned for
# an FDD cell, and extended prefix. A normal-prefix slot's symbol 0 is one step longer, so a job
# whose symbol lies beyond a slot start, seen from the last job, starts a step earlier in its window.
HYPOTHESES = ("normal_tdd", "normal_fdd", "extended")


def is_extended(hypothesis):
    return hypothesis == "extended"


def slot_shift(hypothesis, before):
    """steps by which the job's symbol starts early, i symbols before the pss"""
    if hypothesis == "normal_tdd":
        return int(before >= 10) + int(before >= 17)
    if hypothesis == "normal_fdd":
        return int(before >= 7) + int(before >= 14)
    return 0


# Window placement by the cell control: job j of K starts at p - (4 + K - j) S - 5N/16, with
# S = 137N/128 and p the pss start. In steps of N/128, a normal-prefix symbol then starts 40 steps
# into its window and an extended-prefix one 40 - 23 i steps, i = 4 + K - j symbols before the pss.
# The correlator evaluates N/4 positions per prefix, the first 16 steps and one prefix before that.
def symbols_before(symbols, job):
    return max(0, 4 + max(1, symbols) - job)


def fft_start_steps(extended, before):
    return 40 - 23 * before if extended else 40


def first_position(bw, hypothesis, before):
    """the window position of evaluated position 0, modulo one extended symbol"""
    n = BANDWIDTHS[bw][0]
    step = n // 128
    extended = is_extended(hypothesis)
    length = lengths(bw)[extended]
    start = (fft_start_steps(extended, before) - slot_shift(hypothesis, before)) * step
    return (start - 16 * step - length) % (n * 5 // 4)


def positions(bw, hypothesis, before):
    """window positions of the N/4 evaluated positions"""
    n = BANDWIDTHS[bw][0]
    return (first_position(bw, hypothesis, before) + np.arange(n // 4)) % (n * 5 // 4)


def timing_offset(bw, extended, before):
    """the job's own fft start relative to its window, for evaluated position 0"""
    n = BANDWIDTHS[bw][0]
    return (fft_start_steps(extended, before) - 16) * (n // 128)


def rho_codes(snr_db):
    """rho = SNR / (SNR + 1) in U1.15 and the prefix bias (23/32) k(rho) in U0.16"""
    snr = 10.0 ** (snr_db / 10.0)
    rho_code = int(round(snr / (snr + 1.0) * 2 ** 15))
    rho = rho_code / 2.0 ** 15
    weight = -(1.0 - rho ** 2) * np.log(1.0 - rho ** 2) / (2.0 * rho)
    bias_code = int(round(23.0 / 32.0 * weight * 2 ** 16))
    return rho_code, bias_code


class Stream:
    """OFDM symbols with their cyclic prefixes, a frequency offset and noise, as int16 samples"""

    def __init__(self, rng, bw, extended, snr_db, offset, symbols, base):
        n, n_rb = BANDWIDTHS[bw]
        self.n = n
        self.base = base
        pieces = []
        self.fft_starts = []
        position = 0
        k = np.concatenate((np.arange(-6 * n_rb, 0), np.arange(1, 6 * n_rb + 1)))
        for index in range(symbols):
            if extended:
                prefix = n // 4
            else:
                prefix = n * 10 // 128 if index % 7 == 0 else n * 9 // 128
            spectrum = np.zeros(n, dtype=complex)
            spectrum[k % n] = rng.choice([-1, 1], k.size) + 1j * rng.choice([-1, 1], k.size)
            body = np.fft.ifft(spectrum)
            pieces.append(np.concatenate((body[-prefix:], body)))
            self.fft_starts.append(base + position + prefix)
            position += prefix + n
        signal = np.concatenate(pieces)
        signal *= 2500.0 / np.sqrt(np.mean(np.abs(signal) ** 2) / 2.0)
        index = np.arange(signal.size)
        signal = signal * np.exp(2j * np.pi * (offset * index / n + rng.random()))
        noise_power = np.mean(np.abs(signal) ** 2) / 10.0 ** (snr_db / 10.0)
        noise = rng.normal(0, np.sqrt(noise_power / 2), signal.size) + \
            1j * rng.normal(0, np.sqrt(noise_power / 2), signal.size)
        received = signal + noise
        self.samples = (np.clip(np.round(received.real), -32767, 32767) +
                        1j * np.clip(np.round(received.imag), -32767, 32767))

    def pairs(self, start):
        first = start - self.base
        count = 3 * self.n // 2
        early = self.samples[first:first + count]
        late = self.samples[first + self.n:first + self.n + count]
        assert first >= 0 and late.size == count, "window outside the stream"
        return early, late


def job_terms(early, late, length, candidates):
    """gamma and energy at every candidate position for one prefix length"""
    product = early * np.conj(late)
    energy = 0.5 * (np.abs(early) ** 2 + np.abs(late) ** 2)
    product_sum = np.concatenate(([0], np.cumsum(product)))
    energy_sum = np.concatenate(([0], np.cumsum(energy)))
    d = np.arange(candidates)
    return product_sum[d + length] - product_sum[d], energy_sum[d + length] - energy_sum[d]


def fixed_job_terms(early, late, bw, length, candidates):
    """integer gamma and phi sums of the rounded pair terms, in the accumulator scale"""
    shift = TERM_SHIFT[bw]
    er, ei = early.real.astype(np.int64), early.imag.astype(np.int64)
    lr, li = late.real.astype(np.int64), late.imag.astype(np.int64)
    half = 1 << (shift - 1)
    product_re = (er * lr + ei * li + half) >> shift
    product_im = (ei * lr - er * li + half) >> shift
    # the half-sum of the energies rounded right by the same shift
    energy = (er * er + ei * ei + lr * lr + li * li + (1 << shift)) >> (shift + 1)
    d = np.arange(candidates)
    sums = []
    for term in (product_re, product_im, energy):
        running = np.concatenate(([0], np.cumsum(term)))
        sums.append(running[d + length] - running[d])
    return sums


def metric_codes(fixed_terms, rho_code):
    """result metric of every position: (|gamma| - rho phi) / 2 over 128, clamped"""
    gamma_re = sum(terms[0] for terms in fixed_terms)
    gamma_im = sum(terms[1] for terms in fixed_terms)
    energy = sum(terms[2] for terms in fixed_terms)
    metric = (np.hypot(gamma_re.astype(float), gamma_im.astype(float)) - rho_code * energy / 2.0 ** 15) / 2.0
    return np.clip(np.floor(metric / 128.0), 0, METRIC_MAX).astype(np.int64)


def reference_result(bw, jobs_terms, last_start, last_before, rho_code, bias_code):
    """prefix of an average, the accepted timings of the chosen prefix with their residual and
    metric, and the accepted timings of each of the three averages"""
    rho = rho_code / 2.0 ** 15
    bias = bias_code / 2.0 ** 16
    outcome = {}
    for hypothesis in HYPOTHESES:
        gamma = sum(terms[hypothesis][0] for terms in jobs_terms)
        energy = sum(terms[hypothesis][1] for terms in jobs_terms)
        codes = metric_codes([terms[hypothesis][2] for terms in jobs_terms], rho_code)
        metric = np.abs(gamma) - rho * energy
        best = int(np.argmax(metric))
        # the design rounds each pair's terms; positions this close to the best are accepted
        tolerance = 2e-4 * energy[best] + 1e-9
        near = [int(d) for d in np.nonzero(metric >= metric[best] - tolerance)[0]]
        offset = timing_offset(bw, is_extended(hypothesis), last_before)
        outcome[hypothesis] = {
            "metric": metric[best],
            "energy": energy[best],
            "near": near,
            "timings": [(last_start + d + offset, -np.angle(gamma[d]) / (2 * np.pi)) for d in near],
            "residual": {d: -np.angle(gamma[d]) / (2 * np.pi) for d in near},
            "codes": codes,
        }

    # the prefix rule weighs the tdd-aligned normal average against the extended one
    margin = outcome["extended"]["metric"] - outcome["normal_tdd"]["metric"] + \
        bias * outcome["extended"]["energy"]
    extended = bool(margin > 0)
    certain = abs(margin) > 2e-3 * outcome["extended"]["energy"]
    accept = []
    for hypothesis in ("extended", "normal_tdd") if extended else ("normal_tdd", "extended"):
        found = outcome[hypothesis]
        for d, (timing, _) in zip(found["near"], found["timings"]):
            accept.append((timing, found["residual"][d], int(found["codes"][d])))
        if certain:
            break
    return extended, certain, accept, [outcome[hypothesis]["timings"] for hypothesis in HYPOTHESES]


class Scenario:
    """one averaging run of one entry"""

    def __init__(self, rng, carrier, entry, bw, extended, snr_db, offset, symbols, extra=3):
        self.carrier = carrier
        self.entry = entry
        self.bw = bw
        self.extended = extended
        self.snr_db = snr_db
        self.offset = offset
        self.symbols = symbols
        n = BANDWIDTHS[bw][0]
        self.stream = Stream(rng, bw, extended, snr_db, offset, symbols + extra + 9,
                             int(rng.integers(0, 2 ** 40)))
        self.n = n
        # the pss position is off by up to two search samples
        self.error = int(rng.integers(-2 * n // 128, 2 * n // 128 + 1))
        self.next = 2
        self.job_number = 0

    def restart(self):
        """a new plan, whose first job is job 0"""
        self.job_number = 0

    def take(self, symbols):
        """window start of the next symbol, its job number and the truth for it"""
        index = self.next
        self.next += 1
        job = self.job_number
        self.job_number += 1
        fft_start = self.stream.fft_starts[index]
        before = symbols_before(symbols, job)
        steps = fft_start_steps(self.extended, before) - slot_shift(self.hypothesis(), before)
        start = fft_start - steps * (self.n // 128) + self.error
        return start, job, fft_start

    def hypothesis(self):
        """the stream's windows are placed as for a tdd cell of its prefix"""
        return "extended" if self.extended else "normal_tdd"

    def truth_line(self, fft_start):
        return (f"{self.snr_db} {HYPOTHESES.index(self.hypothesis())} 1 {fft_start} {self.offset} "
                f"{self.n} 0 0 -1\n")


def write_job(stimulus, scenario, gen, start, job, symbols, invalid_at=-1, gap=1, reset_at=-1):
    early, late = scenario.stream.pairs(start)
    stimulus.write(f"1 {scenario.carrier} {scenario.entry} {gen} {invalid_at} {start} {gap} {reset_at} "
                   f"{job} {symbols}\n")
    for e, l in zip(early, late):
        stimulus.write(f"2 {int(e.real)} {int(e.imag)} {int(l.real)} {int(l.imag)}\n")
    return early, late


class Writer:
    """keeps the reference's own context table, as doc/cp_corr.rst defines it

    The job numbered K - 1 or later ends an average with the valid symbols it holds, and with a
    result of valid 0 when that job itself is invalid.
    """

    def __init__(self, stimulus, expect, truth):
        self.stimulus = stimulus
        self.expect = expect
        self.truth = truth
        self.gens = [0] * (NUM_CARRIERS * ENTRIES)
        self.contexts = {}
        self.bw = [5, 5]
        self.symbols = [1, 1]
        self.rho_code = 16384
        self.bias_code = 0
        self.invalid = 0
        self.drops = 0
        self.stale = 0
        self.results = 0

    def config(self, bw0, bw1, symbols0, symbols1, snr_db):
        self.bw = [bw0, bw1]
        self.symbols = [symbols0, symbols1]
        self.rho_code, self.bias_code = rho_codes(snr_db)
        self.stimulus.write(f"4 {self.rho_code} {self.bias_code} {bw0} {bw1} {symbols0} {symbols1}\n")

    def set_gen(self, carrier, entry, gen):
        key = (carrier, entry)
        self.gens[carrier * ENTRIES + entry] = gen
        self.stimulus.write(f"5 {carrier * ENTRIES + entry} {gen}\n")
        if key in self.contexts and self.contexts[key]["gen"] != gen:
            del self.contexts[key]

    def reset(self):
        self.contexts = {}
        self.invalid = self.drops = self.stale = 0

    def job(self, scenario, invalid_at=-1, gap=1, reset_at=-1, gen=None, symbols=None):
        key = (scenario.carrier, scenario.entry)
        gen = self.gens[scenario.carrier * ENTRIES + scenario.entry] if gen is None else gen
        # the job carries its average's K, which may differ from the carrier's present setting
        symbols = self.symbols[scenario.carrier] if symbols is None else symbols
        start, job, truth_start = scenario.take(symbols)
        before = symbols_before(symbols, job)
        early, late = write_job(self.stimulus, scenario, gen, start, job, symbols, invalid_at, gap, reset_at)
        if reset_at >= 0:
            self.reset()
            return
        current = gen == self.gens[scenario.carrier * ENTRIES + scenario.entry]
        if not current:
            self.stale += 1
            return
        if key not in self.contexts:
            if len(self.contexts) >= 2:
                self.drops += 1
                return
            self.contexts[key] = {"gen": gen, "terms": []}
        final = job + 1 >= max(1, symbols)
        if invalid_at >= 0:
            self.invalid += 1
            if final:
                del self.contexts[key]
                self.expect.write(f"3 {scenario.carrier} {scenario.entry} {gen}\n")
            return
        bw = self.bw[scenario.carrier]
        n = BANDWIDTHS[bw][0]
        candidates = n * 5 // 4
        terms = {}
        for hypothesis in HYPOTHESES:
            length = lengths(bw)[is_extended(hypothesis)]
            kept = positions(bw, hypothesis, before)
            gamma, energy = job_terms(early, late, length, candidates)
            fixed = fixed_job_terms(early, late, bw, length, candidates)
            terms[hypothesis] = (gamma[kept], energy[kept], [term[kept] for term in fixed])
        context = self.contexts[key]
        context["terms"].append(terms)
        if final:
            extended, certain, accept, timings = reference_result(bw, context["terms"], start, before,
                                                                  self.rho_code, self.bias_code)
            del self.contexts[key]
            self.results += 1
            self.expect.write(f"1 {scenario.carrier} {scenario.entry} {gen} {int(extended)} {int(certain)} "
                              f"{len(accept)}\n")
            for timing, residual, code in accept:
                self.expect.write(f"2 {timing} {int(round(residual * 2 ** 20))} {code}\n")
            for index, near in enumerate(timings):
                self.expect.write(f"6 {index} {len(near)}\n")
                for timing, residual in near:
                    self.expect.write(f"7 {timing} {int(round(residual * 2 ** 20))}\n")
            self.truth.write(scenario.truth_line(truth_start))

    def checkpoint(self):
        self.expect.write(f"9 {self.invalid} {self.drops} {self.stale}\n")

    def finish(self):
        self.stimulus.write("0\n")
        self.expect.write(f"9 {self.invalid} {self.drops} {self.stale}\n0\n")


def case_snr(rng, writer):
    for bw in (0, 5):
        for extended in (False, True):
            for snr_db in (20, 10, 5, 0):
                writer.config(bw, bw, 4, 4, snr_db)
                offset = float(rng.uniform(-0.45, 0.45))
                scenario = Scenario(rng, 0, 1, bw, extended, snr_db, offset, 4)
                for _ in range(4):
                    writer.job(scenario, gap=int(rng.integers(0, 3)))


def case_half(rng, writer):
    for bw in (0, 5):
        for extended in (False, True):
            for offset in (0.5, -0.5):
                writer.config(bw, bw, 4, 4, 10)
                scenario = Scenario(rng, 1, 2, bw, extended, 10, offset, 4)
                for _ in range(4):
                    writer.job(scenario, gap=1)


def case_average(rng, writer):
    # two entries on carriers of different bandwidth, their jobs interleaved
    for symbols, (bw0, bw1) in ((1, (2, 4)), (4, (2, 5)), (14, (0, 2))):
        writer.config(bw0, bw1, symbols, symbols, 5)
        first = Scenario(rng, 0, 3, bw0, False, 5, float(rng.uniform(-0.4, 0.4)), symbols)
        second = Scenario(rng, 1, 5, bw1, bool(symbols == 4), 5, float(rng.uniform(-0.4, 0.4)), symbols)
        for _ in range(symbols):
            writer.job(first, gap=int(rng.integers(0, 3)))
            writer.job(second, gap=int(rng.integers(0, 3)))

    # two averages of one carrier with K of 2 and 5, as when CP_SYMBOLS changed between their plans
    writer.config(3, 3, 5, 5, 5)
    first = Scenario(rng, 0, 1, 3, False, 5, float(rng.uniform(-0.4, 0.4)), 2)
    second = Scenario(rng, 0, 4, 3, True, 5, float(rng.uniform(-0.4, 0.4)), 5)
    for index in range(5):
        if index < 2:
            writer.job(first, gap=1, symbols=2)
        writer.job(second, gap=1, symbols=5)


def case_invalid(rng, writer):
    writer.config(1, 0, 4, 4, 10)
    # invalid symbols are left out of the average and counted, and the last job ends it
    first = Scenario(rng, 0, 0, 1, False, 10, 0.2, 4, extra=10)
    for index in range(4):
        writer.job(first, invalid_at=int(rng.integers(0, 300)) if index in (1, 2) else -1, gap=2)

    # an invalid last job ends the average with no usable result
    first.restart()
    for index in range(4):
        writer.job(first, invalid_at=int(rng.integers(0, 300)) if index in (0, 3) else -1, gap=2)

    # a generation change drops the partial average; the next jobs start a new one
    second = Scenario(rng, 1, 4, 0, True, 10, -0.3, 4, extra=8)
    writer.job(second, gap=1)
    writer.job(second, gap=1)
    writer.set_gen(1, 4, 3)
    writer.job(second, gap=1, gen=0)
    second.restart()
    for _ in range(4):
        writer.job(second, gap=1)

    # a third entry finds both contexts taken
    a = Scenario(rng, 0, 6, 1, False, 10, 0.1, 4)
    b = Scenario(rng, 1, 7, 0, False, 10, 0.1, 4)
    c = Scenario(rng, 0, 2, 1, False, 10, 0.1, 4, extra=5)
    writer.job(a)
    writer.job(b)
    writer.job(c)
    for _ in range(3):
        writer.job(a)
        writer.job(b)
    for _ in range(4):
        writer.job(c)

    writer.checkpoint()

    # reset in mid-job, then a fresh average from the first cycle after it
    d = Scenario(rng, 0, 1, 1, True, 10, 0.25, 4, extra=5)
    writer.job(d)
    writer.job(d, reset_at=int(rng.integers(10, 300)))
    d.restart()
    for _ in range(4):
        writer.job(d, gap=0)


def case_metric(rng, writer):
    # A strong cell against the rho of 10 dB keeps the metric well above zero, so that its energy
    # part shows in the result.
    for extended in (True, False):
        writer.config(5, 5, 14, 14, 10)
        scenario = Scenario(rng, 0, 6, 5, extended, 30, float(rng.uniform(-0.4, 0.4)), 14)
        for _ in range(14):
            writer.job(scenario, gap=0)


class LteScenario:
    """the cp windows of a confirmation, placed as the cell control places them before one pss
    occurrence of a cell in a waveform of the reference model's generator"""

    def __init__(self, cell, occurrence, error, snr_db):
        self.cell = cell
        self.carrier = 0
        self.entry = 1
        self.bw = cell.bw
        self.extended = cell.extended
        self.snr_db = snr_db
        self.offset = cell.offset
        self.n = BANDWIDTHS[cell.bw][0]
        self.occurrence = occurrence
        # the search's pss index, off by up to two search samples
        self.pss_exact = cell.frame_start + cell.pss_in_frame + occurrence * 75 * self.n
        self.peak = int(round(self.pss_exact)) + error
        self.job_number = 0
        self.stream = self

    def pairs(self, start):
        first = start - self.cell.start_index
        count = 3 * self.n // 2
        samples = self.cell.samples
        assert first >= 0 and first + self.n + count <= samples.size, "window outside the waveform"
        return samples[first:first + count], samples[first + self.n:first + self.n + count]

    def take(self, symbols):
        job = self.job_number
        self.job_number += 1
        spacing = self.n + 9 * self.n // 128
        start = self.peak - (4 + symbols - job) * spacing - 5 * self.n // 16
        return start, job, None

    def hypothesis(self):
        if self.extended:
            return "extended"
        return "normal_tdd" if self.cell.tdd else "normal_fdd"

    def truth_line(self, _):
        """the planted pss start stands in for the symbol timing, which the frame start check uses"""
        frame = self.cell.frame_start + (self.occurrence // 2) * 150 * self.n
        return (f"{self.snr_db} {HYPOTHESES.index(self.hypothesis())} 0 {int(round(self.pss_exact))} "
                f"{self.offset} {self.n} {int(self.cell.tdd)} {self.occurrence % 2} "
                f"{int(round(frame * 256))}\n")


class LteCell:
    """antenna 0 of one cell from the reference model's waveform generator"""

    def __init__(self, seed, bw, extended, tdd, snr_db, start_index, timing, offset, frames, power_db=0.0):
        sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
        from hoh_model import lte, waveform
        self.bw = bw
        self.extended = extended
        self.tdd = tdd
        self.offset = offset
        self.start_index = start_index
        self.frame_start = start_index + timing
        num = lte.Numerology(bw, extended)
        pss, _ = lte.sync_positions(num, tdd)
        self.pss_in_frame = num.useful_start(*pss[0])
        cell = {"cell_id": 394, "timing": timing, "freq_offset": offset, "power_db": power_db,
                "taps": [[0.0, 0.0]], "extended_cp": extended, "tdd": tdd, "tdd_config": 1,
                "serving": False, "layers": 2, "data_order": 16}
        spec = {"seed": seed, "sss_mode": "random", "carriers": [
            {"bandwidth": bw, "extended_cp": extended, "tdd": tdd, "tdd_config": 1, "frames": frames,
             "start_index": start_index, "snr_db": snr_db, "gaps": [], "overflow": [], "cells": [cell]}]}
        streams, _, _ = waveform.generate(spec)
        self.samples = streams[0]["re"] + 1j * streams[0]["im"]


def case_prefix_1m4(rng, writer):
    # The cell of top_smoke_1m4 at seed 1 against the reset rho and bias, which are set for 0 dB,
    # on the pss occurrences 1 to 3 of its waveform. On occurrence 2 the prefix rule takes the
    # extended prefix, whose timing would put the pss estimate five samples late.
    cell = LteCell(1, 0, False, False, 30.0, 312378017992, 1241.12890625, -0.86328125, 4, -4.0)
    for occurrence in (1, 2, 3):
        writer.config(0, 0, 4, 4, 0)
        scenario = LteScenario(cell, occurrence, 0, 30)
        for _ in range(4):
            writer.job(scenario, gap=1)


def case_frame_start(rng, writer, symbols=8):
    # Every pss occurrence of a two-frame waveform, each prefix and duplex mode at 1.4 and 20 MHz,
    # 10 and 30 dB, against the reset rho and bias and with K symbols. The frame starts within the
    # first 30 % of the record, so that every occurrence's windows lie inside it.
    for bw in (0, 5):
        for tdd in (False, True):
            for extended in (False, True):
                for snr_db in (10, 30):
                    n = BANDWIDTHS[bw][0]
                    timing = float(rng.uniform(0.06, 0.3)) * 150 * n
                    cell = LteCell(int(rng.integers(1, 1000)), bw, extended, tdd, float(snr_db),
                                   int(rng.integers(2 ** 30, 2 ** 40)), timing,
                                   float(rng.uniform(-0.45, 0.45)), 2)
                    for occurrence in range(4):
                        writer.config(bw, bw, symbols, symbols, 0)
                        scenario = LteScenario(cell, occurrence, int(rng.integers(-2, 3)) * (n // 128),
                                               snr_db)
                        for _ in range(symbols):
                            writer.job(scenario, gap=0)


def case_frame_start_k4(rng, writer):
    case_frame_start(rng, writer, 4)


CASES = {"snr": case_snr, "half": case_half, "average": case_average, "invalid": case_invalid,
         "metric": case_metric, "prefix_1m4": case_prefix_1m4, "frame_start": case_frame_start,
         "frame_start_k4": case_frame_start_k4}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, help="prefix; writes PREFIX.in, PREFIX.exp and PREFIX.truth")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    with open(str(out) + ".in", "w") as stimulus, open(str(out) + ".exp", "w") as expect, \
            open(str(out) + ".truth", "w") as truth:
        writer = Writer(stimulus, expect, truth)
        CASES[args.case](rng, writer)
        writer.finish()


if __name__ == "__main__":
    main()

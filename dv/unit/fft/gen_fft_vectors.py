#!/usr/bin/env python3
"""Write FFT unit test jobs, input beats and NumPy expected spectra."""

import argparse
import math
import pathlib

import numpy as np

SIZES = {128: 0, 256: 1, 512: 2, 1024: 3, 2048: 4, 1536: 5}
FULL_SCALE = 32767
SQNR_TARGET_DB = 65.0


class Job:
    def __init__(self, points, inverse, gap, samples, min_sqnr, reset_after=-1):
        self.points = points
        self.inverse = inverse
        self.gap = gap
        self.samples = samples
        self.min_sqnr = min_sqnr
        self.reset_after = reset_after

    def expected(self):
        values = self.samples.astype(np.complex128)
        if self.inverse:
            return np.fft.ifft(values) * self.points
        return np.fft.fft(values)

    def beats(self):
        # 1536 points enter as the three stride-3 sequences, one after the other
        if self.points == 1536:
            order = np.concatenate([self.samples[part::3] for part in range(3)])
        else:
            order = self.samples
        return order.reshape(-1, 2)

    def exponent_window(self):
        # lowest and highest block exponent the design may give for this spectrum
        spectrum = self.expected()
        peak = max(np.max(np.abs(spectrum.real)), np.max(np.abs(spectrum.imag)))
        if peak < 1.0:
            return -32, 31
        exact = math.log2(peak)
        low = math.floor(exact) - 14
        high = low
        if exact - math.floor(exact) < 0.01:
            low -= 1
        if math.ceil(exact) - exact < 0.01:
            high += 1
        if self.points == 1536:
            high += 3
        return low, high


def random_samples(rng, points, amplitude):
    real = rng.integers(-amplitude, amplitude + 1, points)
    imag = rng.integers(-amplitude, amplitude + 1, points)
    return real + 1j * imag


def tone(points, bin_index, amplitude):
    index = np.arange(points)
    values = amplitude * np.exp(2j * np.pi * bin_index * index / points)
    return np.round(values.real) + 1j * np.round(values.imag)


def case_sqnr(rng):
    jobs = []
    for points in SIZES:
        for inverse in (0, 1):
            for _ in range(3):
                samples = random_samples(rng, points, FULL_SCALE)
                jobs.append(Job(points, inverse, 0, samples, SQNR_TARGET_DB))
    return jobs


def case_mixed(rng):
    jobs = []
    sizes = list(SIZES)
    for _ in range(48):
        points = sizes[rng.integers(len(sizes))]
        gap = 0 if rng.random() < 0.6 else int(rng.integers(1, 40))
        samples = random_samples(rng, points, FULL_SCALE)
        jobs.append(Job(points, int(rng.integers(2)), gap, samples, SQNR_TARGET_DB))
    return jobs


def case_exponent(rng):
    jobs = []
    for points in SIZES:
        for amplitude, min_sqnr in ((FULL_SCALE, SQNR_TARGET_DB), (256, 30.0), (8, 0.0)):
            samples = random_samples(rng, points, amplitude)
            jobs.append(Job(points, int(rng.integers(2)), 0, samples, min_sqnr))
        jobs.append(Job(points, 0, 0, tone(points, 5, FULL_SCALE), SQNR_TARGET_DB))
        jobs.append(Job(points, 1, 3, np.zeros(points, dtype=np.complex128), 0.0))
    return jobs


def case_latency(rng):
    jobs = []
    for points in SIZES:
        for inverse in (0, 1):
            gap = int(rng.integers(0, 3)) * int(rng.integers(0, 50))
            samples = random_samples(rng, points, FULL_SCALE)
            jobs.append(Job(points, inverse, gap, samples, SQNR_TARGET_DB))
    return jobs


def case_tag(rng):
    jobs = case_mixed(rng)[:24]
    return jobs


def case_reuse(rng):
    # ordered pairs of the shortest and the longest sizes back to back, then three 1536-point jobs
    # before 2048-point ones, so that reorder rows and part slots are reused as early as they can be
    ends = (128, 1024, 2048, 1536)
    sequence = [size for first in ends for second in ends for size in (first, second)]
    sequence += [1536, 1536, 1536, 2048, 128, 2048, 1536, 2048, 2048]
    return [Job(points, int(rng.integers(2)), 0, random_samples(rng, points, FULL_SCALE), SQNR_TARGET_DB)
            for points in sequence]


def case_reset(rng):
    jobs = []
    sizes = list(SIZES)
    for index in range(20):
        points = sizes[index % len(sizes)]
        samples = random_samples(rng, points, FULL_SCALE)
        jobs.append(Job(points, index % 2, 0, samples, SQNR_TARGET_DB))
    # reset while jobs are in flight and in the middle of an input job, then start
    # the next job in the first cycle after reset
    jobs[7].reset_after = 37
    jobs[15].reset_after = 0
    return jobs


CASES = {
    "sqnr": case_sqnr,
    "mixed": case_mixed,
    "exponent": case_exponent,
    "latency": case_latency,
    "tag": case_tag,
    "reset": case_reset,
    "reuse": case_reuse,
}


def write_case(name, seed, out_dir):
    rng = np.random.default_rng(seed)
    jobs = CASES[name](rng)
    out_dir.mkdir(parents=True, exist_ok=True)
    with open(out_dir / "jobs.txt", "w") as jobs_file:
        jobs_file.write(f"{len(jobs)}\n")
        for job in jobs:
            low, high = job.exponent_window()
            jobs_file.write(f"{SIZES[job.points]} {job.points} {job.inverse} {job.gap} "
                            f"{job.reset_after} {low} {high} {job.min_sqnr:.1f}\n")
    with open(out_dir / "beats.txt", "w") as beats_file:
        for job in jobs:
            for pair in job.beats():
                beats_file.write(f"{int(pair[0].real)} {int(pair[0].imag)} "
                                 f"{int(pair[1].real)} {int(pair[1].imag)}\n")
    with open(out_dir / "expected.txt", "w") as expected_file:
        for job in jobs:
            for value in job.expected():
                expected_file.write(f"{value.real:.6f} {value.imag:.6f}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    write_case(args.case, args.seed, pathlib.Path(args.out))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Stimulus and expected results for the PSS searcher testbench.

Usage: search_vectors.py CASE OUTDIR SEED
"""

import pathlib
import sys

import numpy as np

import gen_search_tables as tables
import search_model as model

NOISE_SIGMA = 1500.0
SAMPLE_RATE = 1.92e6
THRESHOLD_MARGIN = 1.25
NOISE_TRIALS = 3
# relative and absolute tolerance of a per-half-frame metric, in units of 2^-16
METRIC_REL_TOL = 0.012
METRIC_ABS_TOL = 8

CASES = {
    # planted cells: (root index, window end position, frequency offset in Hz, SNR in dB)
    "pss_planted": dict(half_frames=2, cycles=1, cells=[
        (0, 1500, 15000.0, 0.0), (1, 5200, -22500.0, 3.0), (2, 9598, 0.0, 6.0),
        (1, 7000, 11000.0, 0.0)], invalid=[]),
    # cells at the first two positions, whose neighbours before them are the last positions
    "pss_wrap": dict(half_frames=2, cycles=2, cells=[
        (2, 0, 0.0, 9.0), (0, 1, -7500.0, 9.0), (1, 4800, 3000.0, 3.0)], invalid=[]),
    # a strong cell at the wrap whose own side peaks would fill the list, a cell 9 dB weaker on
    # another root at the same timing, and a weak cell listed before the side peaks arrive
    "pss_side_peaks": dict(half_frames=2, cycles=1, cells=[
        (0, 9590, 0.0, 10.0), (1, 9590, 0.0, 1.0), (2, 1000, -7500.0, -3.0)], invalid=[]),
    "noise_only": dict(half_frames=2, cycles=1, cells=[], invalid=[]),
    # the reciprocal set of the band stage at 20 MHz, where indices step by 16 native samples
    "pss_band": dict(half_frames=2, cycles=1, bw=5, cells=[
        (0, 2100, 0.0, 3.0), (2, 2100, 0.0, 3.0), (1, 6400, -15000.0, 0.0), (0, 9000, 26000.0, 6.0)],
        invalid=[]),
    "dr7_invalid_first_half_frame": dict(half_frames=2, cycles=2, cells=[
        (0, 4000, 7500.0, 6.0)], plant_cycles=[0], invalid=[
        # overflow burst over the planted window and gaps, all in the first half-frame of cycle 2
        (2, 3950, 60), (2, 200, 1), (2, 8000, 3), (2, 9599, 1)]),
}


def noise(rng, count):
    return NOISE_SIGMA * (rng.standard_normal((2, count)) + 1j * rng.standard_normal((2, count)))


def build_input(case, rng, replicas_time):
    count = model.HALF_FRAME * case["half_frames"] * case["cycles"]
    samples = noise(rng, count)
    noise_power = 2 * NOISE_SIGMA ** 2
    plant_cycles = case.get("plant_cycles", range(case["cycles"]))
    span = model.HALF_FRAME * case["half_frames"]
    for root, position, offset, snr_db in case["cells"]:
        pss = replicas_time[root]
        amplitude = np.sqrt(noise_power * 10 ** (snr_db / 10) / np.mean(np.abs(pss) ** 2))
        gains = np.exp(2j * np.pi * rng.random(2)) * (0.8 + 0.4 * rng.random(2))
        for cycle in plant_cycles:
            for half in range(case["half_frames"]):
                start = cycle * span + half * model.HALF_FRAME + position - (model.WINDOW - 1)
                n = np.arange(start, start + model.WINDOW)
                keep = (n >= 0) & (n < count)
                rotation = np.exp(2j * np.pi * offset * n / SAMPLE_RATE)
                for antenna in range(2):
                    samples[antenna, n[keep]] += (amplitude * gains[antenna] * pss * rotation)[keep]
    invalid = np.zeros(count, bool)
    for half, position, length in case["invalid"]:
        start = half * model.HALF_FRAME + position
        invalid[start:start + length] = True
    values = np.clip(np.round(samples), -32768, 32767)
    values[:, invalid] = 32767 + 32767j
    return values, invalid


def metrics_for(values, invalid, replicas, bw=0):
    metric, _ = model.window_metrics(np.where(invalid, 0, values), replicas)
    if bw != 0:
        metric *= tables.band_noise_gain()
    count = values.shape[1]
    valid = np.zeros(count, bool)
    run = 0
    for n in range(count):
        run = 0 if invalid[n] else min(run + 1, model.WINDOW)
        valid[n] = run == model.WINDOW
    return metric, valid


def threshold_from_noise(rng, replicas, half_frames, bw=0):
    """Largest noise-only accumulated metric over several trials, with a margin."""
    worst = 0.0
    for _ in range(NOISE_TRIALS):
        count = model.HALF_FRAME * half_frames + model.WINDOW
        values = np.round(noise(rng, count))
        metric, _ = model.window_metrics(values, replicas)
        if bw != 0:
            metric *= tables.band_noise_gain()
        best = metric.max(axis=2)[model.WINDOW:]
        total = best[:model.HALF_FRAME * half_frames].reshape(half_frames, model.HALF_FRAME, 3).sum(axis=0)
        worst = max(worst, total.max())
    return int(np.ceil(worst * THRESHOLD_MARGIN))


def expected_list(total, threshold, half_frames, last, hypothesis):
    """Entries of one list as (value, root, position, hypothesis, index, required).

    The list is built candidate by candidate in the order the design decides them, with each
    entry either sure or unsure. A comparison within the metric tolerance of the threshold or of
    the side-peak ratio makes the entries it decides unsure, and so does a sure decision that
    rests on an unsure entry. Unsure entries may be present or absent. Entries that the list had
    no room for are unsure when they are within the tolerance of the largest of them.
    """
    def margin(value):
        return METRIC_REL_TOL * value + half_frames * METRIC_ABS_TOL

    def clear_peak(values, position):
        """larger than its four neighbours by more than the tolerance"""
        value = values[position]
        neighbours = values[(position + np.array([-2, -1, 1, 2])) % model.HALF_FRAME]
        return bool(np.all(value - margin(value) > neighbours + margin(neighbours)))

    def compare(stronger, weaker):
        """'yes', 'no' or 'maybe' for the side-peak rule between two candidates"""
        if model.side_peak(stronger, weaker) is None:
            return "no"
        low = (stronger[0] - margin(stronger[0])) / (weaker[0] + margin(weaker[0]))
        high = (stronger[0] + margin(stronger[0])) / max(weaker[0] - margin(weaker[0]), 1e-9)
        if low > model.SIDE_RATIO:
            return "yes"
        return "maybe" if high > model.SIDE_RATIO else "no"
    # a local maximum whose neighbour is within the tolerance may be taken at either position
    maybe_peaks = np.zeros(total.shape, bool)
    for root in range(3):
        values = total[:, root]
        maybe_peaks[:, root] = np.all([values + margin(values) + margin(np.roll(values, shift)) >= np.roll(values, shift)
                                       for shift in (-2, -1, 1, 2)], axis=0)
    entries = {}
    overflow = []
    for position in model.decision_order():
        for root in range(3):
            value = total[position, root]
            if not maybe_peaks[position, root] or value < threshold - margin(value):
                continue
            candidate = (value, root, int(position))
            sure = value >= threshold + margin(value) and clear_peak(total[:, root], position)
            blocked = False
            for entry, entry_sure in entries.items():
                outcome = compare(entry, candidate)
                if outcome == "yes" and entry_sure:
                    blocked = True
                elif outcome != "no":
                    sure = False
            if blocked:
                continue
            for entry in list(entries):
                outcome = compare(candidate, entry)
                if outcome == "yes" and sure:
                    del entries[entry]
                elif outcome != "no":
                    entries[entry] = False
            entries[candidate] = sure
            ranked = sorted(entries, key=lambda item: -item[0])
            for entry in ranked[model.LIST_HELD:]:
                overflow.append(entry)
                del entries[entry]

    # the list hands over its best PEAK_LIST_LEN of the LIST_HELD entries it holds
    ranked = sorted(entries, key=lambda item: -item[0])
    overflow += ranked[model.PEAK_LIST_LEN:]
    floor = max([value for value, _, _ in overflow], default=0.0)
    result = []
    for entry in ranked + [entry for entry in overflow if entry[0] >= floor - margin(entry[0])]:
        if any(entry == other[:3] for other in result):
            continue
        value, root, position = entry
        required = int(entries.get(entry, False) and entry in ranked[:model.PEAK_LIST_LEN]
                       and value >= floor + margin(value))
        n = last[position]
        result.append((value, root, position, hypothesis[n, root], n - (model.WINDOW - 1), required))
    result.sort(key=lambda item: -item[0])
    return result


def main():
    name, out, seed = sys.argv[1], pathlib.Path(sys.argv[2]), int(sys.argv[3])
    case = CASES[name]
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    replicas = [model.replica_codes(u) for u in model.ROOTS]
    replicas_time = [model.pss_time(u) for u in model.ROOTS]
    bw = case.get("bw", 0)
    threshold = threshold_from_noise(np.random.default_rng(seed + 1000), replicas, case["half_frames"], bw)
    values, invalid = build_input(case, rng, replicas_time)
    metric, valid = metrics_for(values, invalid, replicas, bw)
    count = values.shape[1]
    half_frames = case["half_frames"]

    best = metric.max(axis=2)
    order = np.sort(metric, axis=2)
    second = order[:, :, -2]
    hypothesis = metric.argmax(axis=2) - 4

    prefix = out / f"search_{name}"
    with open(f"{prefix}_replica.txt", "w") as handle:
        for replica in replicas:
            for value in replica:
                handle.write(f"{int(value.real)} {int(value.imag)}\n")
    with open(f"{prefix}_input.txt", "w") as handle:
        for n in range(count):
            flag = int(invalid[n])
            handle.write(f"{flag} {int(values[0, n].real)} {int(values[0, n].imag)} "
                         f"{flag} {int(values[1, n].real)} {int(values[1, n].imag)}\n")
    with open(f"{prefix}_metric.txt", "w") as handle:
        for n in range(count):
            fields = [str(int(valid[n]))]
            for root in range(3):
                fields += [f"{best[n, root]:.3f}", str(hypothesis[n, root]), f"{second[n, root]:.3f}"]
            handle.write(" ".join(fields) + "\n")

    # accumulation and peak lists per cycle
    span = model.HALF_FRAME * half_frames
    lists = []
    for cycle in range(case["cycles"]):
        total = np.zeros((model.HALF_FRAME, 3))
        for half in range(half_frames):
            n = cycle * span + half * model.HALF_FRAME + np.arange(model.HALF_FRAME)
            contribution = np.where(valid[n, None], np.round(best[n]), 0.0)
            total = contribution if half == 0 else total + contribution
        last = cycle * span + (half_frames - 1) * model.HALF_FRAME + np.arange(model.HALF_FRAME)
        lists.append(expected_list(total, threshold, half_frames, last, hypothesis))
    with open(f"{prefix}_peaks.txt", "w") as handle:
        for entries in lists:
            handle.write(f"{len(entries)}\n")
            for metric_value, root, position, hyp, index, required in entries:
                handle.write(f"{root} {position} {hyp} {metric_value:.1f} {index} {required}\n")
    with open(f"{prefix}_config.txt", "w") as handle:
        handle.write(f"{half_frames} {threshold} {count} {case['cycles']} {bw}\n")
    print(f"{name}: threshold {threshold}, lists {[len(entries) for entries in lists]}")
    for entries in lists:
        for entry in entries:
            print(f"  root {entry[1]} position {entry[2]} hypothesis {entry[3]} metric {entry[0]:.0f}"
                  f" required {entry[5]}")


if __name__ == "__main__":
    main()

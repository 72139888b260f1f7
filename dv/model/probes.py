import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hoh_model import confirm, decim, ingress, lte, search, track, waveform  # noqa: E402


def captures_of(streams, truth):
    return [ingress.from_generated(stream, 0) for stream in streams[:2]]


def timing_rms(results, planted, num):
    """RMS of the record timing over 60 records after lock, or after slot 35 without lock"""
    locked = next((r["slot_count"] for r in results if r["lock"] == "LOCKED"), None)
    first = 35 if locked is None else locked
    errors = [r["timing"] - planted["timing"] - r["slot_count"] * num.slot_samples for r in results[first:first + 60]]
    return locked, float(np.sqrt(np.mean(np.square(errors))))


def search_sums(carrier, seed, half_frames):
    """each planted cell's sum at its own position (best of the six nearest), and the largest sum anywhere"""
    streams, truth, _ = waveform.generate({"seed": seed, "sss_mode": "standard", "carriers": [carrier]})
    captures = captures_of(streams, truth)
    samples = np.stack([capture.samples for capture in captures])
    invalid = captures[0].invalid | captures[1].invalid
    bandwidth = lte.bw_code(carrier["bandwidth"])
    positions, decimated, spoiled = decim.decimate_positions(samples, invalid, 0, bandwidth)
    metric, hypothesis, spoiled = search.window_metric(decimated, spoiled, bandwidth=bandwidth)
    total, _ = search.accumulate(metric, hypothesis, spoiled, 0, half_frames)
    sums = []
    for cell in truth["carriers"][0]["cells"]:
        num = lte.Numerology(bandwidth, cell["extended_cp"])
        pss_at, _ = lte.sync_positions(num, cell["tdd"])
        column = ((cell["timing"] + num.useful_start(*pss_at[0])) / num.decimation - positions[0]) % lte.SEARCH_HALF_FRAME
        near = (int(np.floor(column)) + np.arange(-2, 4)) % lte.SEARCH_HALF_FRAME
        sums.append(float(total[cell["sector"], near].max()))
    return sums, float(total.max())


def lone_cell(bandwidth, seed, tdd):
    rng = np.random.default_rng(1000 + seed)
    num = lte.Numerology(bandwidth)
    cell = {"cell_id": int(rng.integers(0, 504)), "timing": float(rng.uniform(0, num.frame_samples)),
            "freq_offset": float(rng.uniform(-2.2, 2.2)), "tdd": tdd}
    return {"bandwidth": bandwidth, "frames": 5, "snr_db": 0.0, "tdd": tdd, "cells": [cell]}


def aligned_site(bandwidth, seed, tdd, backoff_db, sites=((0.0, 0.0),), frames=5):
    """sites of three aligned sectors, each (delay in native samples, power in dB), 10 dB"""
    rng = np.random.default_rng(2000 + seed)
    num = lte.Numerology(bandwidth)
    timing = float(rng.uniform(0, num.frame_samples / 2))
    offset = float(rng.uniform(-2.2, 2.2))
    cells = []
    for delay, power_db in sites:
        group = int(rng.integers(0, 168))
        cells += [{"cell_id": 3 * group + sector, "timing": timing + delay, "freq_offset": offset,
                   "power_db": power_db, "tdd": tdd} for sector in range(3)]
    return {"bandwidth": bandwidth, "frames": frames, "snr_db": 10.0, "tdd": tdd, "backoff_db": backoff_db,
            "cells": cells}


def print_levels(name, sums):
    """one figure line; the number of cells under the reset threshold"""
    sums = np.array(sums)
    below = int(np.sum(sums < search.DETECT_THRESHOLD_RESET))
    print(f"FIGURE search sum over {search.HALF_FRAMES_RESET} half-frames, {name}: smallest {sums.min():.3f}, "
          f"median {np.median(sums):.3f}, {below} of {sums.size} cells below the reset threshold "
          f"(requirement every cell at or above {search.DETECT_THRESHOLD_RESET:.3f})")
    return below


def print_search_levels():
    """noise-only maxima per half-frame count, and the sums of the instrument's cases at the reset settings"""
    for bandwidth, seeds in (("1.4", range(100, 124)), ("20", range(200, 236))):
        maxima = {half_frames: [] for half_frames in range(2, 9)}
        for seed in seeds:
            carrier = {"bandwidth": bandwidth, "frames": 5, "snr_db": 0.0, "cells": [], "noise_only": True}
            streams, truth, _ = waveform.generate({"seed": seed, "sss_mode": "standard", "carriers": [carrier]})
            captures = captures_of(streams, truth)
            samples = np.stack([capture.samples for capture in captures])
            invalid = captures[0].invalid | captures[1].invalid
            _, decimated, spoiled = decim.decimate_positions(samples, invalid, 0, lte.bw_code(bandwidth))
            metric, hypothesis, spoiled = search.window_metric(decimated, spoiled, bandwidth=bandwidth)
            for half_frames in maxima:
                maxima[half_frames].append(search.accumulate(metric, hypothesis, spoiled, 0, half_frames)[0].max())
        for half_frames, values in maxima.items():
            print(f"FIGURE search sum, noise only, {bandwidth} MHz, {half_frames} half-frames, {len(values)} cycles: "
                  f"largest {max(values):.3f}, mean {np.mean(values):.3f}")
    half_frames = search.HALF_FRAMES_RESET
    seeds = range(8)
    below = 0
    below += print_levels("lone cell, 0 dB, 1.4 MHz, FDD and TDD",
                 [s for seed in seeds for tdd in (False, True) for s in search_sums(lone_cell("1.4", seed, tdd), seed, half_frames)[0]])
    for bandwidth in ("3", "5", "10", "15", "20"):
        below += print_levels(f"lone cell, 0 dB, {bandwidth} MHz, FDD and TDD",
                     [s for seed in seeds for tdd in (False, True)
                      for s in search_sums(lone_cell(bandwidth, seed, tdd), seed, half_frames)[0]])
    below += print_levels("three aligned sectors, 10 dB, 1.4 MHz, FDD and TDD",
                 [s for seed in seeds for tdd in (False, True)
                  for s in search_sums(aligned_site("1.4", seed, tdd, 12.0), seed, half_frames)[0]])
    for tdd, backoff_db in ((False, 12.0), (True, 12.0), (True, 16.0)):
        below += print_levels(f"three aligned sectors, 10 dB, 20 MHz, {'TDD' if tdd else 'FDD'}, {backoff_db:g} dB backoff",
                     [s for seed in seeds for s in search_sums(aligned_site("20", seed, tdd, backoff_db), seed, half_frames)[0]])
    # the second site 3 dB down and 192 native samples (12 search samples) later
    below += print_levels("two aligned sites of three sectors, 3 dB apart, 10 dB, 20 MHz, FDD",
                 [s for seed in range(6) for s in search_sums(aligned_site("20", seed, False, 12.0,
                                                                           ((0.0, 0.0), (192.0, -3.0)), 3),
                                                              seed, half_frames)[0]])
    return below


def three_path_timing(seed, spacing):
    taps = [[0.0, -3.0], [spacing, 0.0], [3 * spacing, -6.0]]
    scenario = {"seed": seed, "carriers": [{"bandwidth": "20", "frames": 5, "snr_db": 10.0, "cells": [
        {"cell_id": 88, "timing": 3000.61, "freq_offset": -0.7, "taps": taps}]}]}
    streams, truth, _ = waveform.generate(scenario)
    planted = truth["carriers"][0]["cells"][0]
    num = lte.Numerology(5)
    cell = track.CellState(num, 88, planted["timing"] + 0.1, -0.7, planted["pilot_codes"])
    return timing_rms(track.track(cell, captures_of(streams, truth), 95), planted, num)


def frequency_residual(bandwidth, offset, seed=11, snr_db=5.0):
    """RMS of freq_offset against the planted offset over 60 records after lock

    The cell is seeded 0.02 subcarrier and 0.2 sample off its truth.
    """
    scenario = {"seed": seed, "carriers": [{"bandwidth": bandwidth, "frames": 5, "snr_db": snr_db, "cells": [
        {"cell_id": 77, "timing": 700.3, "freq_offset": offset}]}]}
    streams, truth, _ = waveform.generate(scenario)
    planted = truth["carriers"][0]["cells"][0]
    num = lte.Numerology(bandwidth)
    cell = track.CellState(num, 77, planted["timing"] + 0.2, offset + 0.02, planted["pilot_codes"])
    results = track.track(cell, captures_of(streams, truth), 95)
    locked = next((r["slot_count"] for r in results if r["lock"] == "LOCKED"), None)
    if locked is None:
        return None, None
    errors = [r["fields"]["freq_offset"] / 65536 - offset for r in results[locked:locked + 60]]
    return locked, float(np.sqrt(np.mean(np.square(errors))))


def aligned_sectors(seed):
    table, signs = lte.standard_sss_tables()
    cells = [{"cell_id": 3 * 55 + sector, "timing": 1500.4, "freq_offset": 0.2, "taps": [[0.0, 0.0]]}
             for sector in range(3)]
    scenario = {"seed": seed, "sss_mode": "standard", "carriers": [
        {"bandwidth": "1.4", "frames": 1, "snr_db": 10.0, "cells": cells}]}
    streams, truth, _ = waveform.generate(scenario)
    num = lte.Numerology(0)
    pss_at, _ = lte.sync_positions(num, False)
    decoded = {}
    for joint in (False, True):
        decoded[joint] = []
        for sector in range(3):
            result = confirm.sss_stage(captures_of(streams, truth), 0, 1500.4 + num.useful_start(*pss_at[0]), 0.2,
                                       sector, table, signs, joint=joint)
            decoded[joint].append((result["group"], result["position"], result["confidence"]))
    return decoded


def window_error_confirmations(cells_count, offsets, seeds=range(1, 5)):
    """detections confirmed (planted N1 at the reset SSS_THRESHOLD) at 1.4 MHz and 10 dB with the
    windows placed each number of samples early and late, per channel estimate"""
    table, signs = lte.standard_sss_tables()
    num = lte.Numerology(0)
    pss_at, _ = lte.sync_positions(num, False)
    counts = {(offset, joint): [0, 0] for offset in offsets for joint in (True, False)}
    for seed in seeds:
        rng = np.random.default_rng(seed)
        group = int(rng.integers(0, 168))
        timing = 1500 + float(rng.uniform(0, 1))
        cells = [{"cell_id": 3 * group + sector, "timing": timing, "freq_offset": 0.1, "taps": [[0.0, 0.0]]}
                 for sector in range(cells_count)]
        scenario = {"seed": seed, "sss_mode": "standard", "carriers": [
            {"bandwidth": "1.4", "frames": 1, "snr_db": 10.0, "cells": cells}]}
        streams, truth, _ = waveform.generate(scenario)
        captures = captures_of(streams, truth)
        pss_start = timing + num.useful_start(*pss_at[0])
        for offset in offsets:
            for sign in (1, -1):
                for sector in range(cells_count):
                    for joint in (True, False):
                        result = confirm.sss_stage(captures, 0, pss_start + sign * offset, 0.1, sector, table, signs,
                                                   joint=joint)
                        counts[offset, joint][0] += result["group"] == group and \
                            result["confidence"] >= confirm.SSS_THRESHOLD
                        counts[offset, joint][1] += 1
    return counts


def print_window_errors():
    for cells_count in (1, 3):
        counts = window_error_confirmations(cells_count, (2, 5, 9, 16))
        for (offset, joint), (confirmed, total) in counts.items():
            print(f"FIGURE {cells_count} aligned cells, 1.4 MHz, 10 dB, windows {offset} samples off, "
                  f"{'joint' if joint else 'element-wise'} estimate: {confirmed} of {total} confirmed")


def level_bias(bandwidth, snr_db):
    """mean of rs_power, noise and sinr over 20 records less the planted values, dB"""
    scenario = {"seed": 3, "carriers": [{"bandwidth": bandwidth, "frames": 2, "snr_db": snr_db, "cells": [
        {"cell_id": 12, "timing": 500.25}]}]}
    streams, truth, _ = waveform.generate(scenario)
    planted = truth["carriers"][0]["cells"][0]
    num = lte.Numerology(bandwidth)
    cell = track.CellState(num, 12, planted["timing"], 0.0, planted["pilot_codes"])
    results = track.track(cell, captures_of(streams, truth), 20)
    scale = truth["carriers"][0]["scale"] ** 2
    planted_db = {"rs_power": 10 * np.log10(scale), "noise": 10 * np.log10(scale) - snr_db, "sinr": snr_db}
    return {field: float(np.mean([r["fields"][field] for r in results]) / 256 - planted_db[field])
            for field in planted_db}


def single_path_spread(bandwidth, snr_db):
    """delay_spread of 20 records each at three fractional delays of one clean path, samples"""
    spreads = []
    for fraction in (0.0, 0.25, 0.5):
        scenario = {"seed": 3, "carriers": [{"bandwidth": bandwidth, "frames": 2, "snr_db": snr_db, "cells": [
            {"cell_id": 12, "timing": 500 + fraction}]}]}
        streams, truth, _ = waveform.generate(scenario)
        planted = truth["carriers"][0]["cells"][0]
        num = lte.Numerology(bandwidth)
        cell = track.CellState(num, 12, planted["timing"], 0.0, planted["pilot_codes"])
        results = track.track(cell, captures_of(streams, truth), 20)
        spreads += [r["fields"]["delay_spread"] / 256 for r in results]
    return min(spreads), float(np.mean(spreads)), max(spreads)


def print_spreads():
    for bandwidth in ("1.4", "3", "5", "10", "15", "20"):
        for snr_db in (18.0, 30.0):
            low, mean, high = single_path_spread(bandwidth, snr_db)
            print(f"FIGURE delay spread, single path, {bandwidth} MHz, {snr_db:g} dB: {low:.2f} to {high:.2f} "
                  f"samples, mean {mean:.2f}")


def acquisition_1m4(seed, table, signs):
    rng = np.random.default_rng(100 + seed)
    planted = {"cell_id": int(rng.integers(0, 504)), "timing": float(rng.uniform(0, 19200)),
               "freq_offset": float(rng.uniform(-2.2, 2.2)), "tdd": bool(seed % 2)}
    scenario = {"seed": seed, "sss_mode": "standard",
                "carriers": [{"bandwidth": "1.4", "frames": 3, "snr_db": 0.0, "cells": [planted]}]}
    streams, truth, _ = waveform.generate(scenario)
    captures = captures_of(streams, truth)
    samples = np.stack([capture.samples for capture in captures])
    invalid = captures[0].invalid | captures[1].invalid
    positions, decimated, spoiled = decim.decimate_positions(samples, invalid, 0, 0)
    peaks, _ = search.search(decimated, spoiled, 0, 4, 0.5, int(positions[0]))
    accepted = []
    for peak in peaks[:4]:
        pss_start = int(peak["search_index"]) + lte.SEARCH_HALF_FRAME
        offset = search.hypothesis_subcarriers(peak["hypothesis"])
        found = confirm.cp_stage(captures, 0, pss_start, offset)[False]
        total = offset + found["residual"]
        result = confirm.sss_stage(captures, 0, pss_start, total, peak["root"], table, signs)
        if result["confidence"] < confirm.SSS_THRESHOLD:
            continue
        num = lte.Numerology(0, result["extended_cp"])
        pss_at, _ = lte.sync_positions(num, result["tdd"])
        frame = (pss_start - num.useful_start(*pss_at[result["half_frame"]])) % num.frame_samples
        accepted.append({"cell_id": result["cell_id"], "frame": frame, "offset": round(total, 3),
                         "confidence": result["confidence"]})
    return planted, accepted


def sidelobe_jumps(bandwidth, snr_db, fraction):
    scenario = {"seed": 4, "carriers": [{"bandwidth": bandwidth, "frames": 2, "snr_db": snr_db, "cells": [
        {"cell_id": 301, "timing": 1234 + fraction}]}]}
    streams, truth, _ = waveform.generate(scenario)
    planted = truth["carriers"][0]["cells"][0]
    num = lte.Numerology(bandwidth)
    loop = track.loops.LoopParams(timing_gains={"acquisition": (0.0, 0.0), "tracking": (0.0, 0.0)})
    cell = track.CellState(num, 301, planted["timing"], 0.0, planted["pilot_codes"],
                           params=track.TrackParams(loop=loop))
    results = track.track(cell, captures_of(streams, truth), 38)
    errors = np.array([r["timing_error"] for r in results if r["timing_error"] is not None])
    return int(np.sum(np.abs(errors) > 1.0)), errors.size


def seed_error_timing(seed_error):
    scenario = {"seed": 3, "carriers": [{"bandwidth": "20", "frames": 5, "snr_db": 10.0, "cells": [
        {"cell_id": 57, "timing": 1000.37, "freq_offset": 0.3}]}]}
    streams, truth, _ = waveform.generate(scenario)
    planted = truth["carriers"][0]["cells"][0]
    num = lte.Numerology(5)
    cell = track.CellState(num, 57, planted["timing"] + seed_error, 0.31, planted["pilot_codes"])
    results = track.track(cell, captures_of(streams, truth), 95)
    return timing_rms(results, planted, num)


def main():
    if sys.argv[1:] == ["window_error"]:
        print_window_errors()
        return
    if sys.argv[1:] == ["spread"]:
        print_spreads()
        return
    if sys.argv[1:] == ["search"]:
        below = print_search_levels()
        print(f"ERROR: {below} planted cells below the reset threshold" if below else "TEST PASSED")
        return
    for seed_error in (0.1, 0.25, 0.4):
        locked, rms = seed_error_timing(seed_error)
        print(f"single path, 20 MHz, 10 dB, seeded {seed_error} sample late: lock at slot {locked}, "
              f"loop RMS {rms:.4f} sample over 60 records")
    for bandwidth, snr_db in (("1.4", 0.0), ("1.4", 5.0), ("1.4", 10.0), ("20", 0.0), ("20", 10.0)):
        for fraction in (0.0, 0.5):
            jumps, slots = sidelobe_jumps(bandwidth, snr_db, fraction)
            print(f"first path more than one sample off, {bandwidth} MHz, {snr_db} dB, fraction {fraction}: "
                  f"{jumps} of {slots} slots")
    table, signs = lte.standard_sss_tables()
    correct = 0
    for seed in range(8):
        planted, accepted = acquisition_1m4(seed, table, signs)
        errors = [((found["frame"] - planted["timing"] + 9600) % 19200) - 9600 for found in accepted]
        good = any(found["cell_id"] == planted["cell_id"] and abs(error) <= 1
                   for found, error in zip(accepted, errors))
        correct += good
        print(f"acquisition, 1.4 MHz, 0 dB, trial {seed}: planted {planted['cell_id']} "
              f"{'TDD' if planted['tdd'] else 'FDD'} offset {planted['freq_offset']:+.2f}, "
              f"accepted {accepted}, frame errors {np.round(errors, 2).tolist()}")
    print(f"acquisition, 1.4 MHz, 0 dB: {correct} of 8 correct")
    for spacing in (1.7, 2.5, 3.3, 4.5, 6.5, 13.0):
        for seed in (1, 2):
            locked, rms = three_path_timing(seed, spacing)
            print(f"paths at 0 (-3 dB), {spacing:g} (0 dB) and {3 * spacing:g} (-6 dB) samples, 20 MHz, 10 dB, "
                  f"seed {seed}: lock at slot {locked}, RMS {rms:.4f} sample over 60 records")
    print_search_levels()
    for seed in (1, 2, 3):
        decoded = aligned_sectors(seed)
        for joint, name in ((False, "element-wise"), (True, "joint")):
            print(f"three time-aligned sectors of N1 = 55, 1.4 MHz, 10 dB, seed {seed}, {name} PSS channel: "
                  f"(N1, position, confidence) {decoded[joint]}")
    for bandwidth in ("1.4", "3", "5", "10", "15", "20"):
        for snr_db in (0.0, 5.0, 10.0, 15.0, 20.0, 25.0):
            bias = level_bias(bandwidth, snr_db)
            print(f"mean level less planted, {bandwidth} MHz, single path, {snr_db} dB: "
                  + ", ".join(f"{field} {value:+.2f} dB" for field, value in bias.items()))
    for bandwidth in ("1.4", "20"):
        for offset in (-2.2, -0.5, 1.5, 2.2):
            locked, rms = frequency_residual(bandwidth, offset)
            print(f"frequency, {bandwidth} MHz, 5 dB, planted {offset:+.1f} subcarrier: lock at slot {locked}, "
                  f"residual RMS {rms} subcarrier over 60 records")


if __name__ == "__main__":
    main()

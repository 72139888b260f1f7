import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hoh_model import (chanest, confirm, decim, equalizer, ingress, lte, receiver, record,  # noqa: E402
                       rotator, search, track, waveform)

failures = []


def check(name, passed, detail):
    print(f"{'PASS' if passed else 'FAIL'}  {name}: {detail}")
    if not passed:
        failures.append(name)


def captures_of(streams, truth, carrier=0):
    start = truth["carriers"][carrier]["start_index"]
    return [ingress.from_generated(stream, start) for stream in streams[2 * carrier:2 * carrier + 2]]


def timing_20mhz():
    scenario = {"seed": 21, "carriers": [{"bandwidth": "20", "frames": 5, "snr_db": 10.0, "cells": [
        {"cell_id": 57, "timing": 1000.37, "freq_offset": 0.3, "taps": [[0.0, 0.0]]}]}]}
    streams, truth, _ = waveform.generate(scenario)
    captures = captures_of(streams, truth)
    planted = truth["carriers"][0]["cells"][0]
    num = lte.Numerology(5)
    cell = track.CellState(num, 57, planted["timing"] + 0.1, 0.3, planted["pilot_codes"])
    results = track.track(cell, captures, 95)

    first_path = []
    loop = []
    locked_at = next((r["slot_count"] for r in results if r["lock"] == "LOCKED"), None)
    for result in results:
        nominal = planted["timing"] + result["slot_count"] * num.slot_samples
        if result["timing_error"] is not None:
            first_path.append(result["timing_before"] + result["timing_error"] - nominal)
        if locked_at is not None and result["slot_count"] >= locked_at:
            loop.append(result["timing"] - nominal)
    first_path = np.array(first_path)
    loop = np.array(loop[:60])
    rms_first = float(np.sqrt(np.mean(first_path ** 2)))
    check("first-path timing, 20 MHz, 10 dB, single path", rms_first <= 1 / 32,
          f"RMS {rms_first:.4f} sample over {first_path.size} slots (bound 1/32, target 1/16)")
    rms_loop = float(np.sqrt(np.mean(loop ** 2))) if loop.size else float("inf")
    check("delay loop after lock, seed 0.1 sample late", loop.size == 60 and rms_loop <= 1 / 16,
          f"lock at slot {locked_at}, RMS {rms_loop:.4f} sample over {loop.size} records")
    offsets = np.array([r["offset"] for r in results[locked_at:]]) - 0.3 if locked_at is not None else np.array([1.0])
    rms_freq = float(np.sqrt(np.mean(offsets ** 2)))
    check("frequency loop after lock", rms_freq <= 0.01, f"RMS {rms_freq:.5f} subcarrier")
    sinr = np.mean([r["meas"]["sinr_db"] for r in results if r["meas"]]) / 256
    check("reported SINR near planted 10 dB", abs(sinr - 10.0) < 1.0, f"mean {sinr:.2f} dB")


def searched(scenario):
    """peak list of the first search cycle at the reset settings, carrier 0"""
    streams, truth, _ = waveform.generate(scenario)
    captures = captures_of(streams, truth)
    samples = np.stack([capture.samples for capture in captures])
    invalid = captures[0].invalid | captures[1].invalid
    positions, decimated, spoiled = decim.decimate_positions(samples, invalid, 0, 0)
    first = search.first_cycle_column(int(positions[0]))
    peaks, _ = search.search(decimated, spoiled, first, search.HALF_FRAMES_RESET, search.DETECT_THRESHOLD_RESET,
                             int(positions[0]))
    return peaks, truth


def search_1m4():
    cells = [{"cell_id": 100, "timing": 3000.3, "freq_offset": 1.05, "taps": [[0.0, 0.0]]},
             {"cell_id": 42, "timing": 7777.6, "freq_offset": -0.48, "taps": [[0.0, 0.0]], "tdd": True}]
    scenario = {"seed": 5, "carriers": [{"bandwidth": "1.4", "frames": 3, "snr_db": 0.0, "cells": cells}]}
    peaks, truth = searched(scenario)
    for planted in truth["carriers"][0]["cells"]:
        num = lte.Numerology(0, planted["extended_cp"])
        pss_at, _ = lte.sync_positions(num, planted["tdd"])
        position = (planted["timing"] + num.useful_start(*pss_at[0])) % lte.SEARCH_HALF_FRAME
        hypothesis = planted["freq_offset"] * 2
        found = [p for p in peaks if p["root"] == planted["sector"]
                 and abs((p["position"] - position + 4800) % 9600 - 4800) <= 1
                 and abs(p["hypothesis"] - hypothesis) <= 1]
        check(f"search finds cell {planted['cell_id']} at 1.4 MHz, 0 dB", len(found) == 1,
              f"planted position {position:.1f} hypothesis {hypothesis:.2f}, "
              f"found {[(int(p['position']), p['hypothesis'], round(p['metric'], 3)) for p in found]}")

    scenario = {"seed": 6, "carriers": [{"bandwidth": "1.4", "frames": 3, "snr_db": 0.0, "cells": [],
                                         "overflow": [[0, 2000, 40]], "gaps": [[1, 5000, 3]]}]}
    streams, truth, _ = waveform.generate(scenario)
    captures = captures_of(streams, truth)
    samples = np.stack([capture.samples for capture in captures])
    invalid = captures[0].invalid | captures[1].invalid
    positions, decimated, spoiled = decim.decimate_positions(samples, invalid, 0, 0)
    metric, hypothesis, spoiled_windows = search.window_metric(decimated, spoiled)
    reset_total, _ = search.accumulate(metric, hypothesis, spoiled_windows, 0, search.HALF_FRAMES_RESET)
    peaks = search.peak_list(reset_total, np.zeros_like(reset_total, dtype=int), search.DETECT_THRESHOLD_RESET)
    check("noise only, no peak over the reset threshold", not peaks,
          f"largest accumulated metric {reset_total.max():.3f}")
    total, _ = search.accumulate(metric, hypothesis, spoiled_windows, 0, 4)
    bad = np.flatnonzero(spoiled_windows[:lte.SEARCH_HALF_FRAME])
    expected = sum(metric[:, bad + h * lte.SEARCH_HALF_FRAME] for h in range(1, 4))
    check("first half-frame writes zero at invalid windows", bad.size > 0 and np.allclose(total[:, bad], expected),
          f"{bad.size} spoiled positions")


def confirm_walk_1m4():
    strong = {"cell_id": 300, "timing": 3000.3, "freq_offset": 0.6, "taps": [[0.0, 0.0]]}
    weak = dict(strong, cell_id=301, power_db=-9.0)
    scenario = {"seed": 7, "carriers": [{"bandwidth": "1.4", "frames": 2, "snr_db": 10.0, "cells": [strong, weak]}]}
    peaks, truth = searched(scenario)
    num = lte.Numerology(0, False)
    pss_at, _ = lte.sync_positions(num, False)
    position = int(round(truth["carriers"][0]["cells"][0]["timing"] + num.useful_start(*pss_at[0]))) \
        % lte.SEARCH_HALF_FRAME
    listed = [(int(p["root"]), int(p["position"]), int(p["hypothesis"])) for p in peaks]
    weak_peak = [n for n, (root, at, _) in enumerate(listed) if root == 1 and abs(at - position) <= 1]
    in_list_order = [n for n, (root, at, _) in enumerate(listed)
                     if not (root == 0 and abs(at - position) <= 2)][:2]
    taken = confirm.confirm_order(listed, [(0, position)], num.n_fft, 2, 7)
    check("weaker cell confirmed ahead of the tracked cell's ridge, 1.4 MHz, 9 dB below",
          len(weak_peak) == 1 and taken[:1] == weak_peak and weak_peak[0] not in in_list_order,
          f"weaker cell peak {weak_peak}, taken {taken}, list order would take {in_list_order}")


def cp_offset():
    scenario = {"seed": 8, "carriers": [{"bandwidth": "5", "frames": 1, "snr_db": 10.0, "cells": [
        {"cell_id": 7, "timing": 2000.0, "freq_offset": 1.23, "taps": [[0.0, 0.0], [2.0, -6.0]]}]}]}
    streams, truth, _ = waveform.generate(scenario)
    captures = captures_of(streams, truth)
    num = lte.Numerology(2)
    pss_at, _ = lte.sync_positions(num, False)
    pss_start = 2000 + num.useful_start(*pss_at[0]) + num.frame_samples // 2
    found = confirm.cp_stage(captures, 2, pss_start, 1.0, symbols=4)[False]
    check("CP estimator recovers a planted fractional offset", abs(found["residual"] - 0.23) < 0.02
          and abs(found["shift"]) <= 1, f"residual {found['residual']:.4f} (planted 0.23), shift {found['shift']}")
    ifo, fraction = confirm.cp.split_offset(found["residual"] + 1.0)
    check("offset split", ifo == 1 and abs(fraction - found["residual"]) < 1e-12, f"IFO {ifo}, FFO {fraction:.4f}")


def standard_sss():
    table, signs = lte.standard_sss_tables()
    decoded = {}
    undecoded = {}
    for sector in range(3):
        scenario = {"seed": 30 + sector, "sss_mode": "standard", "carriers": [
            {"bandwidth": "1.4", "frames": 1, "snr_db": 10.0, "cells": [
                {"cell_id": 3 * 55 + sector, "timing": 1500.4, "freq_offset": 0.2}]}]}
        streams, truth, _ = waveform.generate(scenario)
        captures = captures_of(streams, truth)
        num = lte.Numerology(0)
        pss_at, _ = lte.sync_positions(num, False)
        pss_start = 1500.4 + num.useful_start(*pss_at[0])
        with_signs = confirm.sss_stage(captures, 0, pss_start, 0.2, sector, table, signs)
        without = confirm.sss_stage(captures, 0, pss_start, 0.2, sector, table, np.ones_like(signs))
        decoded[sector] = (with_signs["group"], with_signs["half_frame"], with_signs["position"],
                           with_signs["confidence"])
        undecoded[sector] = without["group"]
    check("standard SSS with root signs, N1 = 55 on all three roots",
          all(value[0] == 55 and value[1] == 0 and value[2] == 0 for value in decoded.values()),
          f"(N1, half-frame, position, confidence) per root {decoded}")
    check("standard SSS without root signs, other roots decode elsewhere",
          undecoded[0] == 55 and undecoded[1] != 55 and undecoded[2] != 55,
          f"N1 per root {undecoded}")


def equalizer_evm():
    for mode, layers, bound in ((equalizer.MODE_MMSE, 2, -15.0), (equalizer.MODE_MRC, 1, -18.0)):
        scenario = {"seed": 11, "carriers": [{"bandwidth": "5", "frames": 1, "snr_db": 25.0, "cells": [
            {"cell_id": 12, "timing": 500.25, "taps": [[0.0, 0.0], [1.5, -4.0], [4.0, -8.0]],
             "serving": True, "layers": layers}]}]}
        streams, truth, grids = waveform.generate(scenario)
        captures = captures_of(streams, truth)
        planted = truth["carriers"][0]["cells"][0]
        num = lte.Numerology(2)
        cell = track.CellState(num, 12, planted["timing"], 0.0, planted["pilot_codes"])
        results, _ = receiver.serving_symbols(cell, captures, 6, mode=mode)
        sent = grids["grid_c0_id12"]
        half = num.n_fft // 2
        estimates, references = [], []
        for result in results:
            grid = sent[0, result["slot"], result["symbol"]]
            data = (np.abs(grid[:, result["k"] + half]) > 0).all(axis=0) if layers == 2 else \
                np.abs(grid[0, result["k"] + half]) > 0
            pilots = set()
            if result["symbol"] in num.reference_symbols():
                for port in range(2):
                    pilots |= set(lte.crs_positions(num, 12, result["symbol"], port).tolist())
            keep = data & ~np.isin(result["k"], list(pilots))
            for layer in range(layers):
                estimates.append(result["estimates"][layer][keep])
                references.append(grid[layer, result["k"][keep] + half])
        evm = equalizer.evm_db(np.concatenate(estimates), np.concatenate(references))
        name = "MMSE, two layers" if mode == equalizer.MODE_MMSE else "MRC, one layer"
        check(f"equalizer EVM, {name}, 5 MHz, 25 dB, three paths", evm <= bound, f"EVM {evm:.2f} dB (bound {bound} dB)")


def formats():
    fields = {"seq_number": 0xBEEF, "cell_id": 503, "carrier": 1, "entry": 5, "slot": 19, "lock": 2,
              "extended_cp": 1, "tdd": 1, "flags": 0x3B, "bw": 4, "frame_start": (1 << 48) - 3,
              "frame_frac": 0xA5, "pps_count": 7, "pps_phase": 200, "pps_offset": -12345,
              "freq_offset": -200000, "freq_word": 0xFEDCBA98, "rs_power": -300, "noise": -32768,
              "sinr": 4000, "delay_spread": 65535, "timing_error": -32768, "freq_error": 32767,
              "last_index": 0x123456789ABC}
    data = record.pack(fields)
    back = record.unpack(data)
    check("record packing round trip", len(data) == 64 and all(back[name] == value for name, value in fields.items()),
          f"word 0 = {int.from_bytes(data[:8], 'little'):016x}")
    word0 = int.from_bytes(data[:8], "little")
    check("record word 0 positions", (word0 >> 16) & 0x1FF == 503 and (word0 >> 32) & 0x1F == 19
          and (word0 >> 48) & 0xFF == 0x3B and (word0 >> 56) & 0x7 == 4, "cell_id, slot, flags, bw")

    sets = rotator.RotatorSets(rotator.freq_word(0.3, 2048), 12345)
    effective = (1 << 47) + 777
    sets.update(rotator.freq_word(0.31, 2048), effective)
    old_phase = rotator.phase([effective], *sets.old)[0]
    new_phase = rotator.phase([effective], *sets.new)[0]
    check("rotator phase continuous at the effective index", old_phase == new_phase and sets.old != sets.new,
          f"phase at m {new_phase:#010x}")

    worst = min(decim.response_figures(decim.stages(bw), lte.Numerology(bw).fs)["alias_rejection_db"]
                for bw in range(1, 6))
    check("decimator alias rejection over the PSS band", worst >= 50.0, f"worst {worst:.1f} dB")
    residual = []
    num = lte.Numerology(5)
    k_known = np.concatenate([lte.crs_positions(num, 0, symbol, 0) for symbol in num.reference_symbols()])
    for delay in np.linspace(-0.45, 0.45, 37):
        taps = chanest.cir(num, k_known, np.exp(-2j * np.pi * k_known * delay / num.n_fft))
        raw = chanest.three_tap_offset(np.abs(taps) ** 2, 0)
        residual.append(chanest.correct_bias(5, raw) - delay)
    check("first-path bias correction within 1/64 sample", np.max(np.abs(residual)) <= 1 / 64,
          f"largest residual {np.max(np.abs(residual)):.5f}")


def main():
    started = time.time()
    for step in (formats, timing_20mhz, search_1m4, confirm_walk_1m4, cp_offset, standard_sss, equalizer_evm):
        step()
    elapsed = time.time() - started
    check("run time", elapsed < 120, f"{elapsed:.1f} s")
    if failures:
        print(f"ERROR: {len(failures)} model self-checks failed: {', '.join(failures)}")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())

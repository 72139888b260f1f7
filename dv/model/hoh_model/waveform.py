import json
import os

import numpy as np

from . import lte

FULL_SCALE = 32768
FRAC_STEPS = 256


def qam_symbols(rng, count, order):
    if order == 4:
        levels = np.array([-1, 1])
    elif order == 16:
        levels = np.array([-3, -1, 1, 3])
    elif order == 64:
        levels = np.array([-7, -5, -3, -1, 1, 3, 5, 7])
    else:
        raise ValueError(f"unsupported qam order {order}")
    scale = np.sqrt(2 * np.mean(levels.astype(float) ** 2))
    re = rng.choice(levels, size=count)
    im = rng.choice(levels, size=count)
    return (re + 1j * im) / scale


class CellConfig:
    def __init__(self, spec, carrier):
        self.cell_id = int(spec["cell_id"])
        self.group = self.cell_id // 3
        self.sector = self.cell_id % 3
        self.timing = float(spec.get("timing", 0.0))
        self.freq_offset = float(spec.get("freq_offset", 0.0))
        self.power_db = float(spec.get("power_db", 0.0))
        self.taps = [(float(delay), float(gain)) for delay, gain in spec.get("taps", [[0.0, 0.0]])]
        self.phase = float(spec.get("phase", 0.0))
        self.extended_cp = bool(spec.get("extended_cp", carrier.get("extended_cp", False)))
        self.tdd = bool(spec.get("tdd", carrier.get("tdd", False)))
        self.tdd_config = int(spec.get("tdd_config", carrier.get("tdd_config", 1)))
        self.data_order = int(spec.get("data_order", 16))
        self.data = bool(spec.get("data", True))
        self.layers = int(spec.get("layers", 2))


def build_grid(num, cell, sss_table, sss_signs, pilot_codes, frames, rng):
    """grid[frame, slot, symbol, port, k + N/2]"""
    active = lte.downlink_symbols(num, cell.tdd, cell.tdd_config)
    pss_at, sss_at = lte.sync_positions(num, cell.tdd)
    sync_k = lte.sync_subcarriers()
    reserved_k = np.arange(-36, 37)
    reserved_k = reserved_k[reserved_k != 0]
    references = num.reference_symbols()
    all_k = num.subcarriers()
    half = num.n_fft // 2
    grid = np.zeros((frames, lte.SLOTS_PER_FRAME, num.symbols_per_slot, 2, num.n_fft), dtype=complex)

    for frame in range(frames):
        for slot in range(lte.SLOTS_PER_FRAME):
            for symbol in range(num.symbols_per_slot):
                if not active[slot, symbol]:
                    continue
                used = np.zeros(num.n_fft, dtype=bool)
                cells = grid[frame, slot, symbol]

                # reference signals
                if symbol in references:
                    reference = references.index(symbol)
                    for port in range(2):
                        k = lte.crs_positions(num, cell.cell_id, symbol, port)
                        values = lte.pilot_values(pilot_codes, num, slot, reference, port)
                        cells[port, k + half] = values
                        used[k + half] = True

                # synchronization signals on port 0
                for position in pss_at:
                    if position == (slot, symbol):
                        used[reserved_k + half] = True
                        cells[0, sync_k + half] = lte.pss_sequence(lte.PSS_ROOTS[cell.sector])
                for half_frame, position in enumerate(sss_at):
                    if position == (slot, symbol):
                        used[reserved_k + half] = True
                        cells[0, sync_k + half] = lte.sss_sequence(
                            sss_table, sss_signs, cell.group, cell.sector, half_frame)

                # data everywhere else
                if cell.data:
                    free = all_k[~used[all_k + half]] + half
                    for port in range(cell.layers):
                        cells[port, free] = qam_symbols(rng, free.size, cell.data_order)
    return grid


def modulate(num, grid):
    """time signal per port, unitary ifft so one unit per resource element"""
    frames = grid.shape[0]
    signal = np.zeros((2, frames * num.frame_samples), dtype=complex)
    for frame in range(frames):
        for slot in range(lte.SLOTS_PER_FRAME):
            for symbol in range(num.symbols_per_slot):
                start = frame * num.frame_samples + num.cp_start(slot, symbol)
                cp = num.cp[symbol]
                for port in range(2):
                    spectrum = np.fft.ifftshift(grid[frame, slot, symbol, port])
                    if not spectrum.any():
                        continue
                    body = np.fft.ifft(spectrum) * np.sqrt(num.n_fft)
                    signal[port, start:start + cp] = body[-cp:]
                    signal[port, start + cp:start + cp + num.n_fft] = body
    return signal


def path_gains(cell, rng):
    """complex gain [antenna, port, path], unit total power per antenna and port"""
    powers = np.array([10 ** (gain / 10) for _, gain in cell.taps])
    powers = powers / powers.sum()
    phases = rng.uniform(0, 2 * np.pi, size=(2, 2, len(cell.taps)))
    return np.sqrt(powers)[None, None, :] * np.exp(1j * phases)


def apply_channel(num, cell, signal, gains, start_index):
    """exact fractional delays as phase slopes over the whole, frame-periodic, record"""
    length = signal.shape[1]
    freqs = np.fft.fftfreq(length)
    spectra = np.fft.fft(signal, axis=1)
    amplitude = 10 ** (cell.power_db / 20)
    index = start_index + np.arange(length)
    rotation = np.exp(2j * np.pi * (cell.freq_offset * index / num.n_fft + cell.phase))
    received = np.zeros((2, length), dtype=complex)
    for antenna in range(2):
        response = np.zeros((2, length), dtype=complex)
        for path, (delay, _) in enumerate(cell.taps):
            slope = np.exp(-2j * np.pi * freqs * (cell.timing + delay))
            response += gains[antenna, :, path, None] * slope[None, :]
        received[antenna] = np.fft.ifft((spectra * response).sum(axis=0)) * amplitude * rotation
    return received


def quantize(samples, scale):
    scaled = samples * scale
    re = np.round(scaled.real)
    im = np.round(scaled.imag)
    clipped = (np.abs(re) > FULL_SCALE - 1) | (np.abs(im) > FULL_SCALE - 1) | (re == -FULL_SCALE) | (im == -FULL_SCALE)
    re = np.clip(re, -FULL_SCALE, FULL_SCALE - 1).astype(np.int32)
    im = np.clip(im, -FULL_SCALE, FULL_SCALE - 1).astype(np.int32)
    return re, im, clipped


def split_timing(value):
    whole = int(np.floor(value))
    fraction = value - whole
    return whole, fraction, int(np.round(fraction * FRAC_STEPS))


def generate_carrier(carrier_spec, sss_table, sss_signs, rng, carrier_index):
    num = lte.Numerology(carrier_spec["bandwidth"], carrier_spec.get("extended_cp", False))
    frames = int(carrier_spec.get("frames", 2))
    start_index = int(carrier_spec.get("start_index", 0))
    length = frames * num.frame_samples
    snr_db = float(carrier_spec.get("snr_db", 20.0))
    noise_only = bool(carrier_spec.get("noise_only", False))
    received = np.zeros((2, length), dtype=complex)
    truth_cells = []
    grids = {}

    for cell_spec in carrier_spec.get("cells", []):
        cell = CellConfig(cell_spec, carrier_spec)
        cell_num = lte.Numerology(num.bw, cell.extended_cp)
        pilot_codes = lte.random_pilot_codes(rng)
        grid = build_grid(cell_num, cell, sss_table, sss_signs, pilot_codes, frames, rng)
        gains = path_gains(cell, rng)
        if cell_spec.get("serving", False):
            grids[f"grid_c{carrier_index}_id{cell.cell_id}"] = grid.astype(np.complex64)
        if not noise_only:
            received += apply_channel(cell_num, cell, modulate(cell_num, grid), gains, start_index)

        first = start_index + cell.timing
        slots = []
        slot_number = 0
        while first + slot_number * cell_num.slot_samples < start_index + length:
            whole, fraction, code = split_timing(first + slot_number * cell_num.slot_samples)
            slots.append({"slot": slot_number % lte.SLOTS_PER_FRAME, "index": whole,
                          "fraction": fraction, "fraction_code": code})
            slot_number += 1
        truth_cells.append({
            "cell_id": cell.cell_id, "group": cell.group, "sector": cell.sector,
            "extended_cp": cell.extended_cp, "tdd": cell.tdd, "tdd_config": cell.tdd_config,
            "timing": first, "freq_offset": cell.freq_offset, "power_db": cell.power_db,
            "snr_re_db": cell.power_db + snr_db, "serving": bool(cell_spec.get("serving", False)), "taps": cell.taps, "phase": cell.phase,
            "gains": [[[[g.real, g.imag] for g in port] for port in antenna] for antenna in gains],
            "slots": slots, "pilot_codes": pilot_codes.tolist(),
        })

    noise_power = 10 ** (-snr_db / 10)
    noise = (rng.standard_normal((2, length)) + 1j * rng.standard_normal((2, length))) * np.sqrt(noise_power / 2)
    received += noise

    backoff_db = float(carrier_spec.get("backoff_db", 12.0))
    scale = FULL_SCALE * 10 ** (-backoff_db / 20) / np.sqrt(np.mean(np.abs(received) ** 2))
    streams = []
    for antenna in range(2):
        re, im, clipped = quantize(received[antenna], scale)
        overflow = clipped.copy()
        present = np.ones(length, dtype=bool)
        for stream_antenna, offset, count in carrier_spec.get("overflow", []):
            if stream_antenna == antenna:
                overflow[offset:offset + count] = True
        for stream_antenna, offset, count in carrier_spec.get("gaps", []):
            if stream_antenna == antenna:
                present[offset:offset + count] = False
        re[~present] = 0
        im[~present] = 0
        overflow[~present] = False
        streams.append({"stream": 2 * carrier_index + antenna, "re": re, "im": im,
                        "overflow": overflow, "present": present})

    truth = {
        "carrier": carrier_index, "bandwidth": num.bw, "n_fft": num.n_fft, "fs": num.fs,
        "extended_cp": num.extended_cp, "frames": frames, "start_index": start_index,
        "length": length, "snr_db": snr_db, "scale": scale, "noise_only": noise_only,
        "gaps": carrier_spec.get("gaps", []), "overflow": carrier_spec.get("overflow", []),
        "cells": truth_cells,
    }
    return streams, truth, grids


def generate(scenario):
    rng = np.random.default_rng(int(scenario.get("seed", 1)))
    if scenario.get("sss_mode", "random") == "standard":
        sss_table, sss_signs = lte.standard_sss_tables()
    else:
        sss_table, sss_signs = lte.random_sss_tables(rng)
    streams = []
    carriers = []
    grids = {}
    for carrier_index, carrier_spec in enumerate(scenario["carriers"]):
        carrier_streams, truth, carrier_grids = generate_carrier(carrier_spec, sss_table, sss_signs, rng,
                                                                 carrier_index)
        streams += carrier_streams
        carriers.append(truth)
        grids.update(carrier_grids)
    truth = {"seed": int(scenario.get("seed", 1)), "sss_mode": scenario.get("sss_mode", "random"),
             "sss_table": sss_table.tolist(), "sss_signs": sss_signs.tolist(), "carriers": carriers}
    return streams, truth, grids


def write_outputs(folder, streams, truth, grids=None):
    os.makedirs(folder, exist_ok=True)
    for stream in streams:
        lines = np.column_stack((stream["re"], stream["im"], stream["overflow"].astype(int),
                                 stream["present"].astype(int)))
        # the text that savetxt writes, in a sixth of its time
        with open(os.path.join(folder, f"stream{stream['stream']}.txt"), "w") as handle:
            handle.write(("%d %d %d %d\n" * len(lines)) % tuple(lines.ravel().tolist()))
    np.savez_compressed(os.path.join(folder, "streams.npz"),
                        **{f"s{stream['stream']}_{name}": stream[name]
                           for stream in streams for name in ("re", "im", "overflow", "present")})
    if grids:
        np.savez_compressed(os.path.join(folder, "grids.npz"), **grids)

    for name, rows in (("sss_candidates.hex", truth["sss_table"]), ("sss_signs.hex", truth["sss_signs"])):
        with open(os.path.join(folder, name), "w") as handle:
            for row in rows:
                handle.writelines(f"{word:08x}\n" for word in lte.pack_sequence_words(row))
    for carrier in truth["carriers"]:
        for cell in carrier["cells"]:
            words = lte.pack_pilot_words(np.array(cell["pilot_codes"]))
            name = f"pilots_c{carrier['carrier']}_id{cell['cell_id']}.hex"
            with open(os.path.join(folder, name), "w") as handle:
                handle.writelines(f"{int(word):08x}\n" for word in words)
    # dumps, not dump, because only the one-shot encoder runs in C
    with open(os.path.join(folder, "truth.json"), "w") as handle:
        handle.write(json.dumps(truth))


def load_streams(folder):
    data = np.load(os.path.join(folder, "streams.npz"))
    streams = {}
    for key in data.files:
        stream, name = key[1:].split("_", 1)
        streams.setdefault(int(stream), {})[name] = data[key]
    return streams

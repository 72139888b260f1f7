#!/usr/bin/env python3
"""Write hoh_chan_tables_pkg.sv, the channel estimator's constant tables."""

import argparse
import math
import pathlib
import subprocess

import numpy as np

# bandwidth code: (N, resource blocks, CIR points M, CIR step D)
BANDWIDTHS = {
    0: (128, 6, 128, 1),
    1: (256, 15, 128, 2),
    2: (512, 25, 128, 4),
    3: (1024, 50, 256, 4),
    4: (1536, 75, 512, 3),
    5: (2048, 100, 512, 4),
}
DB_STEPS = 2560.0
BIAS_ENTRIES = 65
BIAS_FRAC = 4096
GAIN_MIN = 1 << 14


def re_position(k, half):
    """resource element position of logical subcarrier k, DC half way between -1 and 1"""
    k = np.asarray(k, dtype=float)
    return np.where(k < 0, k + half, np.where(k > 0, k + half - 1, half - 0.5))


def pilot_k(n_rb, v_shift, port, second):
    offset = (3 if second else 0) if port == 0 else (0 if second else 3)
    re_index = 6 * np.arange(2 * n_rb) + (offset + v_shift) % 6
    half = 6 * n_rb
    return np.where(re_index < half, re_index - half, re_index - half + 1)


def union_k(n_rb, v_shift, port):
    return np.sort(np.concatenate([pilot_k(n_rb, v_shift, port, second) for second in (False, True)]))


def grid_k(n_rb, points, step):
    q = np.arange(-points // 2, points // 2)
    k = q * step
    occupied = np.abs(k) <= 6 * n_rb
    return q, k, occupied


def interpolation_matrix(n_rb, known, wanted):
    half = 6 * n_rb
    x = re_position(known, half)
    target = re_position(wanted, half)
    matrix = np.zeros((len(wanted), len(known)))
    for column in range(len(known)):
        unit = np.zeros(len(known))
        unit[column] = 1.0
        matrix[:, column] = np.interp(target, x, unit)
    return matrix


def impulse_response(bw, known, values):
    n_fft, n_rb, points, step = BANDWIDTHS[bw]
    q, k, occupied = grid_k(n_rb, points, step)
    grid = np.zeros(points, dtype=complex)
    grid[occupied] = interpolation_matrix(n_rb, known, k[occupied]) @ values
    return np.fft.ifft(np.fft.ifftshift(grid))


def noise_gain(bw, v_shift, port):
    """mean tap power of the noise region per unit of white noise on the pilots"""
    n_fft, n_rb, points, step = BANDWIDTHS[bw]
    known = union_k(n_rb, v_shift, port)
    q, k, occupied = grid_k(n_rb, points, step)
    weights = interpolation_matrix(n_rb, known, k[occupied])
    taps = np.arange(points // 2, 7 * points // 8)
    transform = np.exp(2j * np.pi * np.outer(taps, q[occupied]) / points) / points
    return float(np.mean(np.sum(np.abs(transform @ weights) ** 2, axis=1)))


def parabola(pdp):
    left, middle, right = pdp[-1], pdp[0], pdp[1]
    curvature = left - 2 * middle + right
    if curvature >= 0:
        return 0.0
    return float(np.clip(0.5 * (left - right) / curvature, -0.5, 0.5))


def bias_table(bw):
    n_fft, n_rb, points, step = BANDWIDTHS[bw]
    known = union_k(n_rb, 0, 0)
    delays = np.linspace(-0.5, 0.5, 401)
    raw = []
    for delay in delays:
        taps = impulse_response(bw, known, np.exp(-2j * np.pi * known * delay / n_fft))
        raw.append(parabola(np.abs(taps) ** 2))
    grid = np.linspace(-0.5, 0.5, BIAS_ENTRIES)
    correction = np.interp(grid, np.array(raw), delays) - grid
    return [int(round(value * BIAS_FRAC)) for value in correction]


def grid_gain(bw):
    """16-bit gain and shift that take six times an ls value to unit pilots"""
    n_fft = BANDWIDTHS[bw][0]
    target = 6.0 * math.sqrt(2 * n_fft)
    shift = 0
    while (1 << (18 + shift)) / target >= 2 * GAIN_MIN:
        shift -= 1
    while (1 << (18 + shift)) / target < GAIN_MIN:
        shift += 1
    return int(round((1 << (18 + shift)) / target)), shift


def db(value):
    return int(round(DB_STEPS * math.log10(value)))


def power_scale(bw):
    """mean pilot power is the job sums over 16 N P, with P pilots per port and symbol"""
    n_fft, n_rb = BANDWIDTHS[bw][:2]
    return 16 * n_fft * 2 * n_rb


def noise_scale(bw):
    """pdp sums over the noise region against the mean tap power of the unit-pilot cir"""
    points = BANDWIDTHS[bw][2]
    return 1.5 * points ** 3


def shift_of(scale):
    return int(math.floor(math.log2(scale)))


def power_offset(bw):
    scale = power_scale(bw)
    return db(scale / 2 ** shift_of(scale))


def noise_offset(bw, v_shift):
    scale = noise_scale(bw)
    gain = (noise_gain(bw, v_shift, 0) + noise_gain(bw, v_shift, 1)) / 2
    return db(scale * gain / 2 ** shift_of(scale))


def case_lines(name, entries, width, signed):
    kind = "logic signed" if signed else "logic"
    lines = [f"  function automatic {kind} [{width - 1}:0] {name}(hoh_bw_e bw);", "    case (bw)"]
    for bw, value in entries.items():
        label = ["BW_1M4", "BW_3M", "BW_5M", "BW_10M", "BW_15M", "BW_20M"][bw]
        text = f"-{width}'sd{-value}" if value < 0 else f"{width}'{'s' if signed else ''}d{value}"
        lines.append(f"      {label}: return {text};")
    lines[-1] = lines[-1].replace(lines[-1].split(":")[0].strip(), "default", 1)
    lines += ["    endcase", "  endfunction", ""]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(pathlib.Path(__file__).with_name("hoh_chan_tables_pkg.sv")))
    args = parser.parse_args()

    lines = ["// generated by rtl/est/gen_chan_tables.py, do not edit", "package hoh_chan_tables_pkg;", "",
             "  import hoh_pkg::*;", "",
             f"  localparam int unsigned BIAS_ENTRIES = {BIAS_ENTRIES};",
             f"  localparam int unsigned BIAS_FRAC_W = {int(math.log2(BIAS_FRAC))};", ""]

    gains = {bw: grid_gain(bw) for bw in BANDWIDTHS}
    lines += ["  // grid gain mantissa and the exponent it removes"]
    lines += case_lines("chan_grid_gain", {bw: gains[bw][0] for bw in BANDWIDTHS}, 16, False)
    lines += case_lines("chan_grid_shift", {bw: gains[bw][1] for bw in BANDWIDTHS}, 8, True)
    lines += ["  // exponent taken off the rs power and noise sums before the dB conversion"]
    lines += case_lines("chan_power_shift", {bw: shift_of(power_scale(bw)) for bw in BANDWIDTHS}, 8, True)
    lines += case_lines("chan_noise_shift", {bw: shift_of(noise_scale(bw)) for bw in BANDWIDTHS}, 8, True)
    lines += ["  // rs power offset, 1/256 dB"]
    lines += case_lines("chan_power_offset", {bw: power_offset(bw) for bw in BANDWIDTHS}, 16, True)

    lines += ["  // noise offset per bandwidth and v_shift, 1/256 dB",
              "  function automatic logic signed [15:0] chan_noise_offset(hoh_bw_e bw, logic [2:0] v_shift);",
              "    case ({bw, v_shift})"]
    for bw in BANDWIDTHS:
        for v_shift in range(6):
            value = noise_offset(bw, v_shift)
            text = f"-16'sd{-value}" if value < 0 else f"16'sd{value}"
            lines.append(f"      {{3'd{bw}, 3'd{v_shift}}}: return {text};")
    lines += ["      default: return 16'sd0;", "    endcase", "  endfunction", ""]

    lines += ["  // first-path correction at raw offsets -1/2 to 1/2 in steps of 1/64, 1/4096 sample",
              "  function automatic logic signed [15:0] chan_bias(hoh_bw_e bw, logic [6:0] index);",
              "    case ({bw, index})"]
    for bw in BANDWIDTHS:
        for index, value in enumerate(bias_table(bw)):
            text = f"-16'sd{-value}" if value < 0 else f"16'sd{value}"
            lines.append(f"      {{3'd{bw}, 7'd{index}}}: return {text};")
    lines += ["      default: return 16'sd0;", "    endcase", "  endfunction", "", "endpackage", ""]
    pathlib.Path(args.out).write_text("\n".join(lines))
    subprocess.run(["verible-verilog-format", "--inplace", args.out], check=True)


if __name__ == "__main__":
    main()

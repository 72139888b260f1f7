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
LEAD_ENTRIES = 65
LEAD_STEP_DB = 0.25
SINR_ENTRIES = 129
SINR_STEP_DB = 0.25
SIGNAL_FLOOR = 1 / 64
EXP2_ENTRIES = 64
EXP2_ONE = 1 << 15
LOG_FRAC = 1 << 20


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


def window_gain(bw):
    """largest tap power in the search window per unit of white noise on the pilots"""
    n_fft, n_rb, points, step = BANDWIDTHS[bw]
    known = union_k(n_rb, 0, 0)
    q, k, occupied = grid_k(n_rb, points, step)
    weights = interpolation_matrix(n_rb, known, k[occupied])
    taps = np.arange(-points // 8, points // 2)
    transform = np.exp(2j * np.pi * np.outer(taps, q[occupied]) / points) / points
    return float(np.max(np.sum(np.abs(transform @ weights) ** 2, axis=1)))


def region_gain(bw):
    """mean tap power of the noise region, taps M/2 to 7M/8 - 1, per unit of white noise on the pilots"""
    n_fft, n_rb, points, step = BANDWIDTHS[bw]
    known = union_k(n_rb, 0, 0)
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


def lead_table(bw):
    """single-path offset against the ratio of the local maximum to the tap before it"""
    n_fft, n_rb, points, step = BANDWIDTHS[bw]
    known = union_k(n_rb, 0, 0)
    delays = np.linspace(-0.5, 0.5, 401)
    ratio = []
    for delay in delays:
        pdp = np.abs(impulse_response(bw, known, np.exp(-2j * np.pi * known * delay / n_fft))) ** 2
        ratio.append(10 * math.log10(pdp[0] / pdp[-1]))
    grid = np.arange(LEAD_ENTRIES) * LEAD_STEP_DB
    return [int(round(value * BIAS_FRAC)) for value in np.interp(grid, np.array(ratio), delays)]


def sinr_table():
    """sinr from the received to noise ratio x, with the signal floored at 1/64 of the received"""
    table = []
    for index in range(SINR_ENTRIES):
        ratio = 10 ** (index * SINR_STEP_DB / 10)
        table.append(db(max(ratio - 1, ratio * SIGNAL_FLOOR)))
    return table


def exp2_table():
    return [int(round(EXP2_ONE * 2 ** (index / EXP2_ENTRIES))) for index in range(EXP2_ENTRIES)]


def window_log(bw):
    """log2 of the window noise in pdp words per unit of element noise, less the pdp exponent"""
    points = BANDWIDTHS[bw][2]
    return int(round(LOG_FRAC * math.log2(window_gain(bw) * 4 * points ** 2)))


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
    """difference sums of d / 2 over 8 (2 N_RB - 2) terms, 1.5 N each, in the units of the power sums"""
    n_fft, n_rb = BANDWIDTHS[bw][:2]
    return 1.5 * 8 * (2 * n_rb - 2) * 2 * n_fft / 4


def region_scale(bw):
    """noise region sum in pdp words per unit of element noise, less the pdp exponent"""
    points = BANDWIDTHS[bw][2]
    return 3 * points // 8 * region_gain(bw) * 4 * points ** 2


def shift_of(scale):
    return int(math.floor(math.log2(scale)))


def power_offset(bw):
    scale = power_scale(bw)
    return db(scale / 2 ** shift_of(scale))


def noise_offset(bw):
    scale = noise_scale(bw)
    return db(scale / 2 ** shift_of(scale))


def region_offset(bw):
    scale = region_scale(bw)
    return db(scale / 2 ** shift_of(scale))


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


def offset_lines(name, table, default):
    """a 65-entry signed table per bandwidth, indexed by {bw, index}"""
    lines = [f"  function automatic logic signed [15:0] {name}(hoh_bw_e bw, logic [6:0] index);",
             "    case ({bw, index})"]
    for bw in BANDWIDTHS:
        for index, value in enumerate(table(bw)):
            text = f"-16'sd{-value}" if value < 0 else f"16'sd{value}"
            lines.append(f"      {{3'd{bw}, 7'd{index}}}: return {text};")
    return lines + [f"      default: return 16'sd{default};", "    endcase", "  endfunction", ""]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(pathlib.Path(__file__).with_name("hoh_chan_tables_pkg.sv")))
    args = parser.parse_args()

    lines = ["// generated by rtl/est/gen_chan_tables.py, do not edit", "package hoh_chan_tables_pkg;", "",
             "  import hoh_pkg::*;", "",
             f"  localparam int unsigned BIAS_ENTRIES = {BIAS_ENTRIES};",
             f"  localparam int unsigned BIAS_FRAC_W = {int(math.log2(BIAS_FRAC))};",
             f"  localparam int unsigned LEAD_ENTRIES = {LEAD_ENTRIES};",
             f"  localparam int unsigned SINR_ENTRIES = {SINR_ENTRIES};",
             f"  localparam logic signed [15:0] SINR_FLOOR_DB = -16'sd{-db(SIGNAL_FLOOR)};", ""]

    gains = {bw: grid_gain(bw) for bw in BANDWIDTHS}
    lines += ["  // grid gain mantissa and the exponent it removes"]
    lines += case_lines("chan_grid_gain", {bw: gains[bw][0] for bw in BANDWIDTHS}, 16, False)
    lines += case_lines("chan_grid_shift", {bw: gains[bw][1] for bw in BANDWIDTHS}, 8, True)
    lines += ["  // exponent taken off the power and difference sums before the dB conversion"]
    lines += case_lines("chan_power_shift", {bw: shift_of(power_scale(bw)) for bw in BANDWIDTHS}, 8, True)
    lines += case_lines("chan_noise_shift", {bw: shift_of(noise_scale(bw)) for bw in BANDWIDTHS}, 8, True)
    lines += ["  // rs power offset, 1/256 dB"]
    lines += case_lines("chan_power_offset", {bw: power_offset(bw) for bw in BANDWIDTHS}, 16, True)

    lines += ["  // noise offset, 1/256 dB"]
    lines += case_lines("chan_noise_offset", {bw: noise_offset(bw) for bw in BANDWIDTHS}, 16, True)
    lines += ["  // exponent and offset of the noise region sum, 1/256 dB"]
    lines += case_lines("chan_region_shift", {bw: shift_of(region_scale(bw)) for bw in BANDWIDTHS}, 8, True)
    lines += case_lines("chan_region_offset", {bw: region_offset(bw) for bw in BANDWIDTHS}, 16, True)
    lines += ["  // log2 of the window noise tap per unit of noise, 2^-20"]
    lines += case_lines("chan_window_log", {bw: window_log(bw) for bw in BANDWIDTHS}, 32, True)

    lines += ["  // first-path correction at raw offsets -1/2 to 1/2 in steps of 1/64, 1/4096 sample"]
    lines += offset_lines("chan_bias", bias_table, 0)
    lines += ["  // leading-edge offset at ratios 0 to 16 dB in steps of 1/4 dB, 1/4096 sample"]
    lines += offset_lines("chan_lead", lead_table, BIAS_FRAC // 2)

    lines += ["  // sinr at received to noise ratios 0 to 32 dB in steps of 1/4 dB, 1/256 dB",
              "  function automatic logic signed [15:0] chan_sinr(logic [7:0] index);",
              "    case (index)"]
    for index, value in enumerate(sinr_table()):
        text = f"-16'sd{-value}" if value < 0 else f"16'sd{value}"
        lines.append(f"      8'd{index}: return {text};")
    lines += ["      default: return 16'sd0;", "    endcase", "  endfunction", ""]

    lines += ["  // 2^(i/64), 2^-15",
              "  function automatic logic [15:0] chan_exp2(logic [5:0] index);",
              "    case (index)"]
    for index, value in enumerate(exp2_table()):
        lines.append(f"      6'd{index}: return 16'd{value};")
    lines += ["      default: return 16'd32768;", "    endcase", "  endfunction", "", "endpackage", ""]
    pathlib.Path(args.out).write_text("\n".join(lines))
    subprocess.run(["verible-verilog-format", "--inplace", args.out], check=True)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Input beats and expected elements for the equalizer testbench.

The expected elements follow the equalization and held-symbol rules of doc/interface.rst,
computed here with NumPy in floating point from the values the testbench drives, never from
the design.
"""
import argparse
import pathlib

import numpy as np

BANDWIDTHS = {"1m4": (0, 128, 6), "3m": (1, 256, 15), "5m": (2, 512, 25), "20m": (5, 2048, 100)}
KIND_PILOT, KIND_DATA = 2, 3
DB_STEPS = 2560.0
UNIT = 8192

# case: bandwidth, MMSE or MRC, prefix, subframe mask, slots, windows made invalid or dropped,
# gap between symbols, sink ready percentage
CASES = {
    "mmse": dict(bw="1m4", mrc=0, extended=0, mask=0x3FF, slots=4),
    "mrc": dict(bw="1m4", mrc=1, extended=0, mask=0x3FF, slots=4),
    "extended": dict(bw="3m", mrc=0, extended=1, mask=0x3FF, slots=4),
    "held": dict(bw="1m4", mrc=0, extended=0, mask=0x021, slots=14, start_slot=0,
                 invalid=[(10, 4)], dropped=[(11, 0, 1)], early={(0, 0): (0, 4)}),
    "reset": dict(bw="1m4", mrc=0, extended=0, mask=0x3FF, slots=5, ready=3, reset_after=(1, 2)),
    "rounding": dict(bw="1m4", mrc=1, extended=0, mask=0x3FF, slots=4, snr=60, steps=(38, 39),
                     exponent=-14, relative=120, sinr_tolerance=32, min_snr=35),
    "bandwidth": dict(bw="20m", mrc=0, extended=0, mask=0x3FF, slots=2, gap=4000),
    "backpressure": dict(bw="5m", mrc=0, extended=0, mask=0x3FF, slots=4, ready=10, gap=100),
    "scale": dict(bw="1m4", mrc=0, extended=0, mask=0x3FF, slots=4, scale=22),
    # symbols whose antenna-0 window never came, one reference and one data symbol, with the
    # reference symbol's antenna-0 pilots still delivered
    "half": dict(bw="1m4", mrc=0, extended=0, mask=0x3FF, slots=4, missing=[(1, 0), (2, 3)]),
    # A flat channel of 2^10 (16 + 3j) on every pilot, whose power 265 2^20 is the middle of a
    # step of the reciprocal table, so the least-squares gain of the stream against the model is
    # left to the sqrt(2) constant (3.2e-6) and to rounding. The limit is 1e-5.
    "gain": dict(bw="1m4", mrc=1, extended=0, mask=0x3FF, slots=4, snr=60, exponent=-14,
                 flat=16384 + 3072j, gain_limit=10, min_snr=45),
    # Windows far into the index range, and the one record 2^24 - 2^12 samples before the first
    # window's end, so that a compare of the low 24 bits takes the record for one released after
    # the windows.
    # The serving entry is dropped with three data symbols held and seeded with an extended-prefix
    # cell whose first window is symbol 3, a data symbol of the first cell and a reference symbol
    # of the second.
    "cell_change": dict(bw="1m4", mrc=0, extended=0, mask=0x3FF, slots=3, stop_symbol=3,
                        change=dict(extended=1, start_slot=5, start_symbol=3, slots=3)),
    # The same change in the cycle in which the reader finishes slot 1 symbol 5 and takes symbol 6,
    # with slot 2 symbol 0 still queued behind it, so neither of those two is sent.
    "change_queued": dict(bw="1m4", mrc=0, extended=0, mask=0x3FF, slots=3, stop_symbol=0,
                          change_at_take=2,
                          change=dict(extended=1, start_slot=5, start_symbol=3, slots=3)),
    "reach": dict(bw="1m4", mrc=0, extended=0, mask=0x3FF, slots=2, index_base=0x12_3456_7000,
                  record_age=(1 << 24) - (1 << 12)),
}

# record latency in whole samples per bandwidth code
RECORD_LAG = {0: 308, 1: 628, 2: 1314, 5: 7493}


def reference_symbols(extended):
    return (0, 3) if extended else (0, 4)


def time_weight(extended, symbol):
    if extended:
        return (symbol % 3) / 3
    if symbol in (1, 2, 3):
        return (2208 + 2192 * (symbol - 1)) / 8784
    return (symbol - 4) / 3


def db_code(value):
    if value <= 0:
        return -32768
    return int(np.clip(np.round(DB_STEPS * np.log10(value)), -32767, 32767))


class Case:
    def __init__(self, cfg, rng):
        self.cfg = cfg
        self.rng = rng
        self.bw_code, self.n, self.n_rb = BANDWIDTHS[self.cfg["bw"]]
        self.half = 6 * self.n_rb
        self.elements = 12 * self.n_rb
        self.extended = self.cfg["extended"]
        self.symbols_per_slot = 6 if self.extended else 7
        self.cell_id = int(self.rng.integers(0, 504))
        self.v_shift = self.cell_id % 6
        self.sinr_code = 20 * 256
        self.re = np.arange(self.elements)
        self.k = np.where(self.re < self.half, self.re - self.half, self.re - self.half + 1)
        taps = 4
        self.delays = self.rng.uniform(0, 6, size=(2, 2, taps))
        self.gains = (self.rng.normal(size=(2, 2, taps)) + 1j * self.rng.normal(size=(2, 2, taps)))
        self.gains *= 0.5 / np.sqrt(2 * taps)
        # amplitude of channel and noise, so that block exponents come out positive as at the top
        self.amplitude = 2.0 ** self.cfg.get("scale", 0)
        self.drift = (self.rng.normal(size=(2, 2)) + 1j * self.rng.normal(size=(2, 2))) * 0.002

    def channel(self, time):
        if "flat" in self.cfg:
            return np.full((2, 2, self.elements), self.cfg["flat"] * 2.0 ** self.ls_shift(self.cfg["exponent"])
                           / np.sqrt(2))
        h = np.zeros((2, 2, self.elements), dtype=complex)
        for a in range(2):
            for p in range(2):
                phase = np.exp(-2j * np.pi * np.outer(self.k, self.delays[a, p]) / self.n)
                h[a, p] = phase @ self.gains[a, p] + self.drift[a, p] * time
        return h * self.amplitude

    def ls_shift(self, exponent):
        """block exponent of the pilots against that of the data symbol"""
        if "steps" in self.cfg:
            return exponent + 9
        if "flat" in self.cfg:
            return exponent - 1
        return exponent + 1

    def offsets(self, second):
        shifted = (self.v_shift + 3) % 6
        return (shifted, self.v_shift) if second else (self.v_shift, shifted)

    def mantissa(self, values, spread=0):
        """block floating point as the FFT gives it: mantissa and exponent per job"""
        peak = max(np.max(np.abs(values.real)), np.max(np.abs(values.imag)), 1e-9)
        exponent = int(np.ceil(np.log2(peak / 30000.0))) + spread
        if "exponent" in self.cfg:
            exponent = self.cfg["exponent"]
        scaled = np.round(values / 2.0 ** exponent)
        scaled = np.clip(scaled.real, -32768, 32767) + 1j * np.clip(scaled.imag, -32768, 32767)
        return scaled, exponent


def qam16(rng, size):
    levels = np.array([-3, -1, 1, 3]) / np.sqrt(10)
    return rng.choice(levels, size) + 1j * rng.choice(levels, size)


def capture(case, stimulus):
    """beats and pilots of one cell, appended to the stimulus, and its symbols in time order"""
    cfg = case.cfg
    rng = case.rng
    slots = cfg["slots"]
    start_slot = cfg.get("start_slot", 0)
    start_symbol = cfg.get("start_symbol", 0)
    stop_symbol = cfg.get("stop_symbol", case.symbols_per_slot - 1)
    invalid = set(cfg.get("invalid", []))
    dropped = {(slot, symbol): antenna for slot, symbol, antenna in cfg.get("dropped", [])}
    missing = set(cfg.get("missing", []))
    dropped.update({position: 0 for position in missing})
    gap = cfg.get("gap", 40)
    refs = reference_symbols(case.extended)
    noise_power = 10 ** (-cfg.get("snr", 25) / 10)
    symbols = []
    reset_at = None
    for count in range(slots):
        slot = (start_slot + count) % 20
        if not cfg["mask"] >> (slot // 2) & 1:
            continue
        for symbol in range(case.symbols_per_slot):
            if count == 0 and symbol < start_symbol:
                continue
            if count == slots - 1 and symbol > stop_symbol:
                continue
            time = count * case.symbols_per_slot + symbol
            h = case.channel(time)
            layers = 1 if cfg["mrc"] else 2
            x = np.stack([qam16(rng, case.elements) for _ in range(layers)])
            noise = (rng.normal(size=(2, case.elements)) + 1j * rng.normal(size=(2, case.elements)))
            y = (np.einsum("apk,pk->ak", h[:, :layers], x)
                 + noise * np.sqrt(noise_power / 2) * case.amplitude)
            entry = {"slot": slot, "symbol": symbol, "reference": symbol in refs,
                     "invalid": (slot, symbol) in invalid, "dropped": dropped.get((slot, symbol)),
                     "y": [], "ls": None}
            if (slot, symbol) in cfg.get("early", {}).values():
                entry["dropped"] = -1
                symbols.append(entry)
                continue
            for antenna in range(2):
                mant, exponent = case.mantissa(y[antenna], spread=int(rng.integers(0, 2)))
                entry["y"].append(mant * 2.0 ** exponent)
                absent = (slot, symbol) in missing and antenna == 0
                if entry["dropped"] == antenna and not absent:
                    stimulus.append(f"6 {gap} {slot} {symbol} {antenna}")
                    continue
                if not absent:
                    stimulus.append(f"1 {gap} {antenna} {slot} {symbol} {int(entry['invalid'])} {exponent} "
                                    f"{case.n // 2}")
                for beat in range(0 if absent else case.n // 2):
                    fields = []
                    for lane in range(2):
                        b = 2 * beat + lane
                        k = b if b < case.n // 2 else b - case.n
                        if k == 0 or abs(k) > case.half:
                            fields.append("0 0 0 0 0 0")
                            continue
                        re = k + case.half if k < 0 else k + case.half - 1
                        kind, port = KIND_DATA, 0
                        if entry["reference"]:
                            for p, offset in enumerate(case.offsets(symbol != 0)):
                                if re % 6 == offset:
                                    kind, port = KIND_PILOT, p
                        value = mant[re]
                        fields.append(f"1 {kind} {port} {k} {int(value.real)} {int(value.imag)}")
                    stimulus.append("2 " + " ".join(fields))
                early = cfg.get("early", {}).get((slot, symbol))
                if early is not None and antenna == 1:
                    stimulus += [f"6 0 {early[0]} {early[1]} 0", f"6 0 {early[0]} {early[1]} 1"]
                if entry["reference"]:
                    # a flat channel that steps by one code between reference symbols, coarse enough
                    # that the rounding of the time interpolation shows
                    ls_exponent = case.ls_shift(exponent)
                    ls_values = []
                    lines = []
                    for b in range(case.n):
                        k = b if b < case.n // 2 else b - case.n
                        if k == 0 or abs(k) > case.half:
                            continue
                        re = k + case.half if k < 0 else k + case.half - 1
                        for p, offset in enumerate(case.offsets(symbol != 0)):
                            if re % 6 != offset:
                                continue
                            estimate = np.sqrt(2) * (h[antenna, p, re] + (rng.normal() + 1j * rng.normal())
                                                     * np.sqrt(noise_power / 2) * case.amplitude)
                            value = np.round(estimate / 2.0 ** ls_exponent)
                            if "steps" in cfg:
                                value = cfg["steps"][(2 * count + int(symbol != 0)) % 2]
                            if "flat" in cfg:
                                value = cfg["flat"]
                            ls_values.append((p, re // 6, value * 2.0 ** ls_exponent))
                            lines.append(f"4 {p} {re // 6} {re % 6} {k} {int(value.real)} {int(value.imag)}")
                    stimulus.append(f"3 8 {antenna} {slot} {int(symbol != 0)} {int(entry['invalid'])} "
                                    f"{ls_exponent} {len(lines)}")
                    stimulus += lines
                    entry.setdefault("ls_values", {})[antenna] = ls_values
            symbols.append(entry)
            if cfg.get("reset_after") == (slot, symbol):
                # soft reset of the carrier, held for 200 cycles, then a new measured SINR
                stimulus += ["8 50 200", f"5 10 {case.sinr_code}"]
                reset_at = len(symbols)
    return symbols, reset_at


def build(name, seed, out):
    cfg = dict(CASES[name])
    case = Case(cfg, np.random.default_rng(seed))

    # tolerances: per element relative to the estimate in 1e-4, the gain error of the case in
    # 1e-6, SINR in 1/256 dB, and the least implementation SNR in dB
    stimulus = [f"7 {case.bw_code} {cfg['mrc']} {case.extended} {cfg['mask']} {case.cell_id} "
                f"{cfg.get('ready', 100)} {cfg.get('relative', 40)} {cfg.get('gain_limit', 0)} "
                f"{cfg.get('sinr_tolerance', 16)} {cfg.get('min_snr', 45)}"]
    if "index_base" in cfg:
        base = cfg["index_base"]
        record_index = base + case.n - 1 - RECORD_LAG[case.bw_code] - cfg["record_age"]
        stimulus.append(f"9 {base >> 24} {base & 0xFFFFFF} {record_index >> 24} {record_index & 0xFFFFFF}")
    stimulus.append(f"5 10 {case.sinr_code}")
    symbols, reset_at = capture(case, stimulus)

    # what was sent before a soft reset may be lost with it, and the equalizer starts afresh
    if reset_at is not None:
        expected = [dict(item, optional=True) for item in equalize_all(case, symbols[:reset_at])]
        expected += equalize_all(case, symbols[reset_at:])
    else:
        expected = equalize_all(case, symbols)

    # a new cell in the entry once the first one's last symbol is out, with its own record
    if "change" in cfg:
        later = Case(dict(cfg, **cfg["change"]), case.rng)
        gap = 2000
        if "change_at_take" in cfg:
            gap = -1
            expected = expected[:-cfg["change_at_take"]]
        stimulus += [f"10 {gap} 100 {later.cell_id} {later.extended} {later.cfg['mask']}",
                     f"5 10 {later.sinr_code}"]
        later_symbols, _ = capture(later, stimulus)
        expected += equalize_all(later, later_symbols)
    stimulus.append("0")

    pathlib.Path(out + ".in").write_text("\n".join(stimulus) + "\n")
    lines = []
    for item in expected:
        lines.append(f"1 {item['slot']} {item['symbol']} {len(item['k'])} {int(item['invalid'])} "
                     f"{cfg['mrc']} {int(item.get('optional', False))}")
        for i in range(len(item["k"])):
            x = item["codes"][:, i]
            lines.append(f"2 {item['k'][i]} {x[0]} {x[1]} {x[2]} {x[3]} {item['sinr'][0][i]} "
                         f"{item['sinr'][1][i]}")
    lines.append("0")
    pathlib.Path(out + ".exp").write_text("\n".join(lines) + "\n")


def channel_of(case, entry):
    """interpolated estimate of both antennas and ports, and the mean pilot power"""
    h = np.zeros((2, 2, case.elements), dtype=complex)
    power = []
    second = entry["symbol"] != 0
    for antenna in range(2):
        for p, offset in enumerate(case.offsets(second)):
            pilots = sorted((m, value) for port, m, value in entry["ls_values"][antenna] if port == p)
            positions = np.array([6 * m + offset for m, _ in pilots], dtype=float)
            values = np.array([value for _, value in pilots]) / np.sqrt(2)
            power += list(np.abs(values) ** 2)
            h[antenna, p] = (np.interp(case.re, positions, values.real)
                             + 1j * np.interp(case.re, positions, values.imag))
    return h, float(np.mean(power))


def solve(case, channel, power, y, mrc):
    sigma = power * 10 ** (-case.sinr_code / 2560.0)
    estimates = np.zeros((2, case.elements), dtype=complex)
    sinr = np.zeros((2, case.elements))
    for i in range(case.elements):
        h = channel[:, :, i]
        received = y[:, i]
        if mrc:
            gain = np.sum(np.abs(h[:, 0]) ** 2)
            estimates[0, i] = np.vdot(h[:, 0], received) / gain
            sinr[0, i] = gain / sigma
            continue
        gram = h.conj().T @ h + sigma * np.eye(2)
        inverse = np.linalg.inv(gram)
        raw = inverse @ h.conj().T @ received
        bias = 1 - sigma * np.real(np.diag(inverse))
        estimates[:, i] = raw / bias
        sinr[:, i] = bias / (1 - bias)
    return estimates, sinr


def equalize_all(case, symbols):
    """the held-symbol rule of the interface manual, in time order"""
    mrc = case.cfg["mrc"]
    mask = case.cfg["mask"]
    refs = reference_symbols(case.extended)
    out = []
    last = None
    adjacent = False
    held = []

    def emit(entry, channel, power, invalid):
        y = np.stack(entry["y"])
        estimates, sinr = solve(case, channel, power, y, mrc)
        scaled = np.round(estimates * UNIT)
        codes = np.stack([np.clip(scaled[0].real, -32768, 32767), np.clip(scaled[0].imag, -32768, 32767),
                          np.clip(scaled[1].real, -32768, 32767), np.clip(scaled[1].imag, -32768, 32767)])
        if mrc:
            codes[2:] = 0
        sinr_codes = [[db_code(v) for v in sinr[0]], [0 if mrc else db_code(v) for v in sinr[1]]]
        out.append({"slot": entry["slot"], "symbol": entry["symbol"], "k": case.k, "invalid": invalid,
                    "codes": codes.astype(int), "sinr": sinr_codes})

    def next_masked(entry):
        slot, symbol = entry["slot"], entry["symbol"]
        if symbol < refs[1]:
            return False
        following = (slot + 1) % 20
        return bool(slot % 2) and not mask >> (following // 2) & 1

    for entry in symbols:
        if entry["reference"]:
            if entry["dropped"] is not None or entry["invalid"]:
                for item in held:
                    if last is not None:
                        emit(item, last[0], last[1], item["invalid"])
                held = []
                adjacent = False
                if entry["dropped"] is None and last is not None:
                    emit(entry, last[0], last[1], True)
                continue
            channel, power = channel_of(case, entry)
            for item in held:
                w = time_weight(case.extended, item["symbol"])
                if last is not None and adjacent:
                    emit(item, last[0] + w * (channel - last[0]), power, item["invalid"])
                else:
                    emit(item, channel, power, item["invalid"])
            held = []
            emit(entry, channel, power, False)
            last = (channel, power)
            adjacent = True
            continue
        if entry["dropped"] is not None or last is None:
            continue
        if next_masked(entry):
            for item in held:
                emit(item, last[0], last[1], item["invalid"])
            held = []
            emit(entry, last[0], last[1], entry["invalid"])
        else:
            held.append(entry)
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    pathlib.Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    build(args.case, args.seed, args.out)


if __name__ == "__main__":
    main()

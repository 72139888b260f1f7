#!/usr/bin/env python3
"""Stimulus and expected loop outputs for the tracking loop testbench.

Expected values come from the reference model's second-order loop, lock detector, rotator sets
and record fields (dv/model/hoh_model). The planted timing and frequency of each cell follow the
case (step, ramp, lock and loss, holdover, command hold-over, resets), and each slot's
measurement is the planted value minus the model's loop value, in the codes of hoh_meas_t.
"""
import argparse
import math

import numpy as np

from hoh_model import cp, lte, loops, record, rotator

NUM_CARRIERS = 2
ENTRIES = 8
SPANS = (548, 412, 480)
CARRIER_BW = (5, 4)
DEFAULTS = {"dll_acq": 0x0800_4000, "dll_trk": 0x0080_1000, "fll_acq": 0x0800_4000,
            "fll_trk": 0x0100_1000, "lock_windows": 0x2814, "lock_errors": 0x0083_0010,
            "lock_sinr": 0}


def gains_of(word):
    return (word & 0xFFFF) / 65536, (word >> 16) / 65536


def params_of(cfg):
    params = loops.LoopParams()
    params.timing_gains = {"acquisition": gains_of(cfg["dll_acq"]), "tracking": gains_of(cfg["dll_trk"])}
    params.freq_gains = {"acquisition": gains_of(cfg["fll_acq"]), "tracking": gains_of(cfg["fll_trk"])}
    params.lock_slots = cfg["lock_windows"] & 0xFF
    params.unlock_slots = cfg["lock_windows"] >> 8 & 0xFF
    params.timing_lock = (cfg["lock_errors"] & 0xFFFF) / 256
    params.freq_lock = (cfg["lock_errors"] >> 16) / 65536
    sinr = cfg["lock_sinr"] & 0xFFFF
    params.sinr_lock = sinr - 65536 if sinr >= 32768 else sinr
    return params


class Cell:
    def __init__(self, carrier, entry, gen, num, params, rng, lock=loops.LOCK_ACQUIRING, start=None):
        self.carrier, self.entry, self.gen, self.num = carrier, entry, gen, num
        if start is None:
            start = int(rng.integers(1 << 20, 1 << 40))
        self.frac = int(rng.integers(0, 256))
        self.frame_start = start
        # the model loop runs on the value less the whole loaded index, to keep float resolution
        base = self.frac / 256
        self.freq_code = int(rng.integers(-3 * 65536, 3 * 65536))
        offset = self.freq_code / 65536
        self.ifo, fraction = cp.split_offset(offset)
        self.timing = loops.SecondOrderLoop(base, params.timing_gains)
        self.freq = loops.SecondOrderLoop(offset, params.freq_gains)
        self.lock = loops.LockDetector(params)
        self.lock.state = lock
        self.word = rotator.freq_word(fraction, num.n_fft)
        self.rotator = rotator.RotatorSets(self.word, 0)
        self.count = 0
        self.slot = int(rng.integers(0, lte.SLOTS_PER_FRAME))
        self.base = base
        self.planted_freq = offset
        # loop values of the latest parameter set and the two before it, latest first
        self.param_set = 0
        self.timings = [self.timing.value] * 3
        self.freqs = [self.freq.value] * 3

    def load_line(self):
        return (f"L {self.carrier} {self.entry} {self.gen} {self.frame_start:x} {self.frac:x} "
                f"{self.freq_code & 0xFFFFFFFF:x} {self.ifo & 0x3F:x} {self.word:x} {self.lock.state}",
                f"X {self.carrier} {self.entry} {self.gen} {self.frame_start:x} {self.frac:x} "
                f"{self.word:x} {self.frame_start:x} 0")


def slot_step(cell, rng, planted_timing, planted_freq, measured=True, freq_valid=True, sinr=2560,
              invalid=False, behind=0, masked=False):
    """one slot: the measurement line, the expected record and command lines

    The slot is measured on the parameter set that is behind sets older than the loop's latest. A
    masked slot has no measurement line: both loops coast, the lock test skips the slot and a
    locked cell reports it in holdover.
    """
    num = cell.num
    count = cell.count
    slot = (cell.slot + count) % lte.SLOTS_PER_FRAME
    frames = (cell.slot + count) // lte.SLOTS_PER_FRAME
    error = planted_timing - (cell.timings[behind] - cell.base)
    timing_code = record.saturate(round(error * 256), 16, True) if measured else 0
    span = int(rng.choice(SPANS))
    angle = 0
    freq_code = 0
    use_freq = measured and freq_valid
    if use_freq:
        truth = planted_freq - cell.freqs[behind]
        angle = record.saturate(round(truth * span / 128 * 65536), 16, True)
        statistic = np.exp(2j * np.pi * angle / 65536)
        freq_error = loops.pair_frequency([(statistic, span * num.n_fft / 128)], num.n_fft)[0]
        freq_code = record.saturate(round(freq_error * 65536), 16, True)
    meas_set = (cell.param_set - behind) % loops.SET_STEPS
    timing_reported, angle_reported = timing_code, angle
    if measured and behind == 1:
        timing_code = loops.correct_code(timing_code, cell.timing.step, 256)
        if use_freq:
            freq_code = loops.correct_code(freq_code, cell.freq.step, 65536)
    elif behind > 1:
        measured = False
        use_freq = False
        timing_code = 0
        freq_code = 0
    if masked:
        measured = use_freq = False
        timing_code = freq_code = 0
    mode = cell.lock.mode()
    if measured:
        cell.timing.update(timing_code / 256, mode)
        if use_freq:
            cell.freq.update(freq_code / 65536, mode)
        else:
            cell.freq.coast()
    else:
        cell.timing.coast()
        cell.freq.coast()
    if masked:
        if cell.lock.state == loops.LOCK_LOCKED:
            cell.lock.state = loops.LOCK_HOLDOVER
        state = cell.lock.state
    else:
        state = cell.lock.update(measured, timing_code, freq_code, sinr, use_freq)
    frame_timing = cell.timing.value + frames * num.frame_samples
    frame_start, frame_frac = record.timing_fields(frame_timing)
    frame_start += cell.frame_start
    effective = int(math.floor(cell.timing.value + frames * num.frame_samples + (slot + 1) * num.slot_samples))
    effective = (effective + cell.frame_start) % (1 << 48)
    word = rotator.freq_word(cell.freq.value - cell.ifo, num.n_fft)
    old_offset = cell.rotator.new[1]
    cell.rotator.update(word, effective)
    freq_offset = record.saturate(round(cell.freq.value * 65536), 32, True)
    cell.count += 1
    cell.param_set = (cell.param_set + 1) % loops.SET_STEPS
    cell.timings = [cell.timing.value] + cell.timings[:-1]
    cell.freqs = [cell.freq.value] + cell.freqs[:-1]
    flags_invalid = 1 if invalid else 0
    timing_valid = int((measured or behind > 1) and not invalid)
    earlier = int(behind > 0 and timing_valid)
    meas = (f"M {cell.carrier} {cell.entry} {cell.gen} {slot} {flags_invalid} 0 {timing_valid} "
            f"{timing_reported & 0xFFFF:x} {int(freq_valid)} {angle_reported & 0xFFFF:x} {span:x} "
            f"{sinr & 0xFFFF:x} {meas_set}")
    expect = (f"E {cell.carrier} {cell.entry} {cell.gen} {slot} {frame_start % (1 << 48):x} {frame_frac:x} "
              f"{freq_offset & 0xFFFFFFFF:x} {word:x} {state} {int(measured)} {int(use_freq)} "
              f"{timing_code & 0xFFFF:x} {freq_code & 0xFFFF:x} {earlier}")
    command = (f"X {cell.carrier} {cell.entry} {cell.gen} {frame_start % (1 << 48):x} {frame_frac:x} "
               f"{word:x} {effective:x} {cell.param_set}")
    del old_offset
    cell.effective = effective
    if masked:
        return [expect, command]
    return [meas, expect, command]


def config_lines(cfgs):
    lines = []
    for carrier, cfg in enumerate(cfgs):
        lines.append(f"C {carrier} {CARRIER_BW[carrier]} {cfg['dll_acq']:x} {cfg['dll_trk']:x} {cfg['fll_acq']:x} "
                     f"{cfg['fll_trk']:x} {cfg['lock_windows']:x} {cfg['lock_errors']:x} "
                     f"{cfg['lock_sinr'] & 0xFFFF:x}")
    return lines


def planted(case, cell, count, rng, state):
    """planted timing offset (samples, relative to the load) and total frequency"""
    if case in ("ramp", "wrap", "late"):
        return state["t0"] + state["t_rate"] * count, state["f0"] + state["f_rate"] * count
    timing = state["t0"] + (state["t_step"] if count >= state["step_at"] else 0.0)
    freq = state["f0"] + (state["f_step"] if count >= state["step_at"] else 0.0)
    if case in ("lock", "holdover", "reset", "hold"):
        timing += rng.normal(0, state["t_noise"])
        freq += rng.normal(0, state["f_noise"])
    return timing, freq


def build(case, seed):
    rng = np.random.default_rng(seed)
    cfgs = [dict(DEFAULTS), dict(DEFAULTS)]
    if case in ("lock", "holdover", "reset", "hold"):
        cfgs[1]["lock_windows"] = 0x0604
        cfgs[1]["lock_sinr"] = 512
    if case == "step":
        cfgs[1]["dll_acq"] = 0x0800_6000
        cfgs[1]["fll_trk"] = 0x0200_2000
    params = [params_of(cfg) for cfg in cfgs]
    lines = config_lines(cfgs)
    slots = {"step": 70, "ramp": 60, "lock": 70, "holdover": 60, "hold": 40, "reset": 40, "wrap": 30,
             "late": 60}[case]
    backpressure = {"hold": 3}.get(case, 0)
    lines.append(f"B {backpressure}")

    cells = {}
    states = {}

    def load(carrier, entry, gen):
        num = lte.Numerology(CARRIER_BW[carrier])
        # Frames start less than one frame below 2^48 and the planted timing falls, so the first
        # frame advance crosses the index wrap with a negative loop step.
        start = (1 << 48) - int(rng.integers(1, num.frame_samples)) if case == "wrap" else None
        cell = Cell(carrier, entry, gen, num, params[carrier], rng, start=start)
        cells[(carrier, entry)] = cell
        states[(carrier, entry)] = {
            "t0": rng.uniform(-4, 4) if case == "step" else rng.uniform(-1, 1),
            "t_step": rng.uniform(-0.8, 0.8), "step_at": int(rng.integers(slots // 2, slots - 10)),
            "f0": cell.planted_freq + rng.uniform(-0.1, 0.1), "f_step": rng.uniform(-0.03, 0.03),
            "t_rate": rng.uniform(-0.02, 0.02), "f_rate": rng.uniform(-2e-4, 2e-4),
            "t_noise": 0.05, "f_noise": 0.002,
        }
        if case == "wrap":
            states[(carrier, entry)].update(t0=rng.uniform(-1, -0.5), t_rate=rng.uniform(-0.03, -0.01))
        lines.extend(cell.load_line())

    for carrier in range(NUM_CARRIERS):
        for entry in range(ENTRIES):
            load(carrier, entry, int(rng.integers(0, 16)))

    soft_reset_at = slots // 2 if case == "reset" else None
    reset_at = slots // 3 if case == "reset" else None
    for count in range(slots):
        if count == reset_at:
            lines.append("W")
            lines.append("K 1")
        if count == soft_reset_at:
            # the idle load lines still name the last reloaded cell, (1, 7), so a load taken
            # without a handshake would revive it and its measurement below would not be dropped
            lines.append("W")
            lines.append("S 1")
            for entry in range(ENTRIES):
                old = cells[(1, entry)]
                lines.append(f"M 1 {entry} {old.gen} 3 0 0 1 10 1 100 224 a00 0")
            lines.append("W")
            lines.append(f"K {ENTRIES}")
            for entry in range(ENTRIES):
                gen = (cells[(1, entry)].gen + 1) % 16
                lines.append(f"G 1 {entry} {gen}")
                load(1, entry, gen)
        order = list(cells)
        rng.shuffle(order)
        for position, key in enumerate(order):
            if count == reset_at and position == 5:
                # reset while measurements are queued and one is in progress
                lines.append("R")
                for reload in list(cells):
                    load(reload[0], reload[1], cells[reload].gen)
            cell = cells[key]
            state = states[key]
            timing, freq = planted(case, cell, cell.count, rng, state)
            measured = True
            freq_valid = True
            sinr = int(rng.integers(1024, 4096))
            invalid = False
            if case == "lock" and key[1] % 2 == 1 and slots // 3 <= count < 2 * slots // 3:
                sinr = int(rng.integers(-1024, 256))
            if case == "holdover":
                draw = rng.random()
                if key[1] < 4 and 20 <= count < 30:
                    measured = False
                elif draw < 0.15:
                    measured = False
                    invalid = draw < 0.05
                elif draw < 0.3:
                    freq_valid = False
            if case == "ramp" and rng.random() < 0.1:
                freq_valid = False
            # Entries 0 and 1 are measured one set late in every slot from 10 to 39, as when every
            # command reaches the scheduler after its slot has begun. The others are one set late at
            # random and sometimes two, which the loop must not use.
            behind = 0
            if case == "late" and cell.count >= 2:
                draw = rng.random()
                if key[1] < 2 and 10 <= count < 40:
                    behind = 1
                elif draw < 0.3:
                    behind = 1
                elif draw < 0.36:
                    behind = 2
            lines.extend(slot_step(cell, rng, timing, freq, measured, freq_valid, sinr, invalid, behind))
        if case == "reset" and count == reset_at - 1:
            # a stale measurement that must be dropped
            cell = cells[(0, 3)]
            lines.append(f"M 0 3 {(cell.gen + 1) % 16} 5 0 0 1 20 1 200 224 a00 0")
    lines.append("W")
    lines.append(f"K {ENTRIES if case == 'reset' else 0}")
    lines.append("Q")
    return lines


def build_masked(seed):
    """TDD cells whose uplink slots have no measurement, each masked slot reached by the index"""
    rng = np.random.default_rng(seed)
    cfgs = [dict(DEFAULTS, lock_windows=0x0803), dict(DEFAULTS, lock_windows=0x0803)]
    params = [params_of(cfg) for cfg in cfgs]
    lines = config_lines(cfgs)
    lines.append("B 0")
    lines.append("O")
    masks = (0x021, 0x155, 0x021, 0x155, 0x001, 0x021, 0x155, 0x3FF)
    first_slots = (0, 1)
    cells = []
    for carrier in range(NUM_CARRIERS):
        num = lte.Numerology(CARRIER_BW[carrier])
        base = int(rng.integers(1 << 20, 1 << 40))
        for entry in range(ENTRIES):
            cell = Cell(carrier, entry, int(rng.integers(0, 16)), num, params[carrier], rng,
                        start=base + int(rng.integers(0, 64)))
            cell.slot = first_slots[carrier]
            cell.mask = masks[entry]
            cell.plant = {"t0": rng.uniform(-0.5, 0.5), "t_rate": rng.uniform(-0.01, 0.01),
                          "f0": cell.planted_freq + rng.uniform(-0.02, 0.02),
                          "f_rate": rng.uniform(-1e-4, 1e-4)}
            cells.append(cell)
            lines.extend(cell.load_line())
            lines.append(f"T {carrier} {entry} {cell.mask:x}")

    def masked(cell):
        slot = (cell.slot + cell.count) % lte.SLOTS_PER_FRAME
        return not cell.mask >> (slot // 2) & 1

    def planted_now(cell):
        plant = cell.plant
        return plant["t0"] + plant["t_rate"] * cell.count, plant["f0"] + plant["f_rate"] * cell.count

    for _ in range(40):
        idle = [cell for cell in cells if masked(cell)]
        order = [cell for cell in cells if not masked(cell)]
        rng.shuffle(order)
        for cell in order:
            timing, freq = planted_now(cell)
            lines.extend(slot_step(cell, rng, timing, freq, sinr=int(rng.integers(1024, 4096))))
        lines.append("W")
        # The index moves three quarters into the slot of every cell of the carrier, which lies
        # past each masked cell's point and well before the next slot's.
        for carrier in range(NUM_CARRIERS):
            stepped = [cell for cell in idle if cell.carrier == carrier]
            if not stepped:
                continue
            lead = 45 * stepped[0].num.n_fft // 8
            index = max((cell.effective + lead) % (1 << 48) for cell in stepped) + 1
            lines.append(f"I {carrier} {index:x}")
            for cell in stepped:
                timing, freq = planted_now(cell)
                lines.extend(slot_step(cell, rng, timing, freq, masked=True))
        lines.append("W")
    lines.append("K 0")
    lines.append("Q")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    lines = build_masked(args.seed) if args.case == "masked" else build(args.case, args.seed)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()

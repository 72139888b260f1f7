import numpy as np

from . import chanest, cp, fft, ingress, lte, loops, record, rotator


class TrackParams:
    def __init__(self, backoff=0, estimator=None, loop=None):
        self.backoff = backoff
        self.estimator = chanest.EstimatorParams() if estimator is None else estimator
        self.loop = loops.LoopParams() if loop is None else loop

    def backoff_samples(self, num):
        return min(self.backoff, num.cp[-1] // 2)


class CellState:
    """seeded cell: identity, frame start of its slot 0, total offset in subcarriers"""

    def __init__(self, num, cell_id, frame_start, offset, codes, tdd=False, tdd_config=1,
                 subframe_mask=None, carrier=0, entry=0, params=None):
        self.num = num
        self.cell_id = cell_id
        self.codes = np.asarray(codes)
        self.tdd = tdd
        self.mask = lte.downlink_subframe_mask(tdd, tdd_config) if subframe_mask is None else subframe_mask
        self.carrier = carrier
        self.entry = entry
        self.params = TrackParams() if params is None else params
        self.ifo, fraction = cp.split_offset(offset)
        self.timing = loops.SecondOrderLoop(frame_start, self.params.loop.timing_gains)
        self.freq = loops.SecondOrderLoop(offset, self.params.loop.freq_gains)
        self.rotator = rotator.RotatorSets(rotator.freq_word(fraction, num.n_fft), 0)
        self.pairs = loops.FllPairs()
        self.lock = loops.LockDetector(self.params.loop)
        self.sequence = 0
        # window timing of the set a late slot is still made on
        self.held_timing = None

    def window_timing(self):
        """frame start as the loop command carries it, rounded to 1/256 sample"""
        if self.held_timing is not None:
            return self.held_timing
        return np.round(self.timing.value * 256) / 256

    def window(self, captures, slot_count, symbol):
        num = self.num
        backoff = self.params.backoff_samples(num)
        useful = self.window_timing() + slot_count * num.slot_samples + num.useful_start(0, symbol)
        whole = int(np.floor(useful))
        start = whole - backoff
        spectra = []
        invalid = False
        for capture in captures:
            samples, bad = capture.read(start, num.n_fft)
            invalid |= bad
            turned = self.rotator.apply(samples, start)
            spectra.append(fft.post_fft(fft.forward(turned), self.ifo, start,
                                        fft.ramp_step(backoff, useful - whole, num.n_fft)))
        return spectra, invalid, start, whole


def pps_fields(frame_index, pps_captures):
    """pps_captures holds the last two captures, oldest first, as PPS1 and PPS0"""
    chosen = None
    for capture in (pps_captures or [])[-2:]:
        if ingress.index_before(capture["index"], frame_index):
            chosen = capture
    if chosen is None:
        return {"pps_count": 0, "pps_phase": 0, "pps_offset": 0}, False
    return {"pps_count": chosen["count"], "pps_phase": chosen["phase"],
            "pps_offset": ingress.signed_difference(frame_index, chosen["index"])}, True


def track_slot(cell, captures, slot_count, first_slot=0, pps_captures=None, next_late=False, unmeasured=False):
    """one slot of a seeded cell

    With next_late the slot's loop command reaches the scheduler after the next slot has begun, so
    the next slot is made on this slot's set and the command acts from the slot after it. An
    unmeasured downlink slot gets no windows, as when the scheduler takes the timing after its last
    reference window, and is reported like a masked slot except for the lock runs.
    """
    num = cell.num
    late = cell.held_timing is not None
    slot = (first_slot + slot_count) % lte.SLOTS_PER_FRAME
    subframe = slot // 2
    references = num.reference_symbols()
    estimator = cell.params.estimator
    measured = False
    invalid = False
    pairs = []
    spectra = []
    last_index = 0
    meas = None

    masked = not cell.mask >> subframe & 1
    if not masked and not unmeasured:
        for symbol in references:
            symbol_spectra, bad, start, useful = cell.window(captures, slot_count, symbol)
            invalid |= bad
            last_index = start + num.n_fft - 1
            spectra.append(symbol_spectra)
            ls = {}
            for antenna in range(2):
                for port in range(2):
                    ls[(antenna, port)] = chanest.ls_pilots(symbol_spectra[antenna], num, cell.cell_id,
                                                            slot, symbol, port, cell.codes)
            pair = cell.pairs.update(num, slot_count * num.symbols_per_slot + symbol, useful, not bad, ls)
            if pair is not None:
                pairs.append(pair)
        if not invalid:
            meas = chanest.measure_slot(num, cell.cell_id, slot, spectra, cell.codes, estimator)
            measured = meas["first_path"] is not None
    else:
        cell.pairs.make_stale()
        useful = cell.window_timing() + slot_count * num.slot_samples + num.useful_start(0, references[-1])
        last_index = int(np.floor(useful)) - cell.params.backoff_samples(num) + num.n_fft - 1

    timing_error = meas["first_path"]["timing"] if measured else 0.0
    freq = loops.pair_frequency(pairs, num.n_fft) if measured else None
    freq_error = freq[0] if freq else None
    timing_code = record.saturate(np.round(timing_error * 256), 16, True)
    freq_code = record.saturate(np.round((freq_error or 0.0) * 65536), 16, True)
    sinr_code = record.saturate(meas["sinr_db"], 16, True) if meas else 0

    # a slot made on the set before the loop's latest: errors referred to the latest set
    earlier_set = late and measured
    if earlier_set:
        timing_code = loops.correct_code(timing_code, cell.timing.step, 256)
        timing_error -= loops.step_code(cell.timing.step, 256) / 256
        if freq_error is not None:
            freq_code = loops.correct_code(freq_code, cell.freq.step, 65536)
            freq_error -= loops.step_code(cell.freq.step, 65536) / 65536
    cell.held_timing = None

    timing_before = cell.timing.value + slot_count * num.slot_samples
    window_timing = cell.window_timing()
    mode = cell.lock.mode()
    if measured:
        cell.timing.update(timing_error, mode)
        if freq_error is not None:
            cell.freq.update(freq_error, mode)
        else:
            cell.freq.coast()
    else:
        cell.timing.coast()
        cell.freq.coast()
    state = cell.lock.update(measured, timing_code, freq_code, sinr_code, freq_error is not None, masked=masked)

    # loop command for the next slot, or from the first slot the scheduler has not begun
    effective = int(np.floor(cell.timing.value + (slot_count + 1) * num.slot_samples))
    if next_late:
        effective = int(np.floor(window_timing)) + (slot_count + 2) * num.slot_samples
        cell.held_timing = window_timing
    word = rotator.freq_word(cell.freq.value - cell.ifo, num.n_fft)
    cell.rotator.update(word, effective)

    frame_timing = cell.timing.value + slot_count * num.slot_samples - slot * num.slot_samples
    frame_start, frame_frac = record.timing_fields(frame_timing)
    pps, pps_valid = pps_fields(frame_start, pps_captures)
    flags = ((invalid << record.FLAG_INVALID) | ((not measured) << record.FLAG_NO_MEAS)
             | (measured << record.FLAG_TIMING_VALID) | ((freq_error is not None) << record.FLAG_FREQ_VALID)
             | (pps_valid << record.FLAG_PPS_VALID) | (earlier_set << record.FLAG_EARLIER_SET))
    fields = {
        "seq_number": cell.sequence & 0xFFFF, "cell_id": cell.cell_id, "carrier": cell.carrier,
        "entry": cell.entry, "slot": slot, "lock": state, "extended_cp": int(num.extended_cp),
        "tdd": int(cell.tdd), "flags": flags, "bw": num.bw,
        "frame_start": frame_start, "frame_frac": frame_frac,
        "freq_offset": record.saturate(np.round(cell.freq.value * 65536), 32, True),
        "freq_word": word,
        "rs_power": meas["rs_power_db"] if measured else chanest.DB_MIN,
        "noise": meas["noise_db"] if measured else chanest.DB_MIN,
        "sinr": sinr_code if measured else chanest.DB_MIN,
        "delay_spread": record.saturate(np.round(meas["delay_spread"] * 256), 16, False) if measured else 0,
        "timing_error": timing_code,
        "freq_error": freq_code,
        "last_index": last_index,
        **pps,
    }
    cell.sequence += 1
    return {"slot_count": slot_count, "slot": slot, "fields": fields, "record": record.pack(fields),
            "timing": frame_timing + slot * num.slot_samples, "timing_before": timing_before,
            "offset": cell.freq.value,
            "timing_error": timing_error if measured else None, "freq_error": freq_error,
            "lock": loops.LOCK_NAMES[state], "meas": meas}


def track(cell, captures, slots, first_slot=0, pps_captures=None, late_slots=(), unmeasured=0):
    """late_slots: slot counts made on the set before the loop's latest; unmeasured: leading slots
    without windows"""
    return [track_slot(cell, captures, count, first_slot, pps_captures, count + 1 in late_slots, count < unmeasured)
            for count in range(slots)]

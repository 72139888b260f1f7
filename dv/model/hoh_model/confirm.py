import numpy as np

from . import cp, fft, lte, rotator, sss

# reset SSS_THRESHOLD, 1/256 dB
SSS_THRESHOLD = 512


def cp_stage(captures, bandwidth, pss_start, hypothesis_offset, symbols=8, offsets=range(-8, 9), rho=1.0):
    """CP timing and residual on the symbols before the earliest sss window, for both prefixes

    pss_start is the expected FFT start of the pss symbol (native index). The symbols are the
    fourth and earlier before the pss, so they end before the tdd sss, stepping back by whole
    other-prefix symbols. For a tdd cell with normal prefix they lie beyond a slot start, so
    its best shift comes out N/128 samples early.
    """
    results = {}
    for extended in (False, True):
        num = lte.Numerology(bandwidth, extended)
        step = num.n_fft + num.cp[-1]
        starts = [pss_start - (4 + i) * step for i in range(symbols)]
        word = rotator.freq_word(hypothesis_offset, num.n_fft)
        first = min(starts) + min(offsets) - num.cp[-1]
        count = max(starts) + max(offsets) + num.n_fft - first
        turned = []
        for capture in captures:
            samples, _ = capture.read(first, count)
            turned.append(rotator.rotate(samples, first, word, 0))
        combined = None
        for samples in turned:
            found = cp.cp_ml(samples, first, starts, num.n_fft, num.cp[-1], offsets, rho)
            if combined is None:
                combined = found
            else:
                combined["gamma"] = combined["gamma"] + found["gamma"]
                combined["energy"] = combined["energy"] + found["energy"]
        metric = np.abs(combined["gamma"]) - rho * combined["energy"]
        best = int(np.argmax(metric))
        results[extended] = {"shift": int(list(offsets)[best]), "metric": float(metric[best]),
                             "residual": float(-np.angle(combined["gamma"][best]) / (2 * np.pi))}
    return results


def symbol_spectra(captures, num, useful_start, offset, backoff):
    ifo, fraction = cp.split_offset(offset)
    word = rotator.freq_word(fraction, num.n_fft)
    whole = int(np.floor(useful_start))
    start = whole - backoff
    spectra = []
    for capture in captures:
        samples, _ = capture.read(start, num.n_fft)
        turned = rotator.rotate(samples, start, word, 0)
        spectra.append(fft.post_fft(fft.forward(turned), ifo, start,
                                    fft.ramp_step(backoff, useful_start - whole, num.n_fft)))
    return spectra


def sss_stage(captures, bandwidth, pss_start, offset, sector, table, signs, backoff=None, positions=(0, 1, 2, 3),
              joint=True):
    """pss check at IFO-1..IFO+1, then the 336-candidate detection over the allowed positions"""
    num = lte.Numerology(bandwidth)
    backoff = num.cp[-1] // 2 if backoff is None else backoff
    pss_spectra = symbol_spectra(captures, num, pss_start, offset, backoff)
    shift, channel, scores = sss.pss_check(pss_spectra, sector, joint=joint)
    sss_spectra = []
    for position, (tdd, extended) in enumerate(sss.POSITIONS):
        if position not in positions:
            sss_spectra.append(None)
            continue
        position_num = lte.Numerology(bandwidth, extended)
        start = sss.sss_window_start(position_num, pss_start, tdd)
        sss_spectra.append(symbol_spectra(captures, num, start, offset, backoff))
    result = sss.detect(sss_spectra, channel, shift, sector, table, signs)
    result["shift"] = shift
    result["pss_scores"] = scores
    return result


def confirm_order(peaks, entries, n_fft, confirm_max, free_entries):
    """peaks (list order) that start confirmations, in the order they are taken

    peaks are (root, native index, hypothesis) and entries (root, native index) for those in use.
    A peak within two search positions of an entry of its root modulo 5 ms is matched and never
    taken. A peak within 128 positions (n_fft samples) of one is taken only on a second walk of the
    list, after every other unmatched peak, and only while confirm_max and the free entries leave
    room. The exception is a possible alias pair with an entry taken earlier in the same walk (see
    delay_doppler_alias), which is taken on the first walk.
    """
    half = 75 * n_fft

    def distance(first, second):
        gap = (first - second) % half
        return min(gap, half - gap)

    held = [(root, index % half, None) for root, index in entries]
    taken = []
    deferred = False
    for second_walk in (False, True):
        if second_walk and not deferred:
            break
        for number, (root, index, hypothesis) in enumerate(peaks):
            gaps = [(distance(index, position), entry_hypothesis)
                    for held_root, position, entry_hypothesis in held if held_root == root]
            if any(gap <= 2 * n_fft // 128 for gap, _ in gaps):
                continue
            ridge = any(gap <= n_fft and not (entry_hypothesis is not None and
                                              delay_doppler_alias(hypothesis, entry_hypothesis))
                        for gap, entry_hypothesis in gaps)
            if not second_walk and ridge:
                deferred = True
                continue
            if len(taken) >= min(confirm_max, free_entries):
                continue
            taken.append(number)
            held.append((root, index % half, hypothesis))
    return taken


def delay_doppler_alias(hypothesis, entry_hypothesis):
    """whether a peak may be the cell whose alias took the entry

    A Zadoff-Chu sequence moved by k subcarriers matches the same sequence delayed, so a cell gives
    a peak at its own hypothesis and aliases k whole subcarriers (2k hypotheses) away. Each search
    segment loses more at a larger offset, so the alias nearer zero can outrank the cell itself.
    Only |k| of 2 or more is counted, because the ridge of a strong cell one subcarrier off is the
    case the ridge rule protects.
    """
    step = hypothesis - entry_hypothesis
    return step % 2 == 0 and abs(step) >= 4 and abs(hypothesis) > abs(entry_hypothesis)

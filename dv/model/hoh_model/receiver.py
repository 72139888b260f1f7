import numpy as np

from . import chanest, equalizer, lte

# SINR taken before the first measured record of the serving cell, dB
DEFAULT_SINR_DB = 30.0

# cycles per sample and record latency by bandwidth code, as the interface manual gives them
CYCLES_PER_SAMPLE = (176, 88, 44, 22, 44 / 3, 11)
RECORD_LATENCY = (54272, 55296, 57856, 62976, 74240, 82432)


def interpolation_weight(num, symbol):
    """w(l) of a data symbol from the reference symbol before it, from the nominal symbol starts"""
    if not num.extended_cp:
        if 1 <= symbol <= 3:
            return (2208 + 2192 * (symbol - 1)) / 8784
        return (symbol - 4) / 3
    return {1: 1 / 3, 2: 2 / 3, 4: 1 / 3, 5: 2 / 3}[symbol]


def reference_estimate(num, cell, spectra, slot, symbol):
    """H[antenna, port, k] on every occupied subcarrier and the mean pilot power P"""
    channel = np.zeros((2, 2, num.num_subcarriers), dtype=complex)
    power = []
    for antenna in range(2):
        for port in range(2):
            k, values = chanest.ls_pilots(spectra[antenna], num, cell.cell_id, slot, symbol, port, cell.codes)
            channel[antenna, port] = equalizer.full_channel(num, k, values)
            power.append(np.mean(np.abs(values) ** 2))
    return channel, float(np.mean(power))


def sinr_schedule(num, records):
    """(release time in samples, SINR in dB) of every measured record of the cell"""
    schedule = []
    for item in records:
        fields = item["fields"]
        if fields["flags"] >> 2 & 1:
            continue
        release = fields["last_index"] + RECORD_LATENCY[num.bw] / CYCLES_PER_SAMPLE[num.bw]
        schedule.append((release, fields["sinr"] / 256.0))
    return schedule


def latest_sinr(schedule, time):
    sinr = DEFAULT_SINR_DB
    for release, value in schedule or []:
        if release <= time:
            sinr = value
    return sinr


def data_mask(num, cell_id, tdd, slot, symbol, k):
    """elements that carry data: no pilot of either port, not in the band of a PSS or SSS"""
    keep = np.ones(k.size, dtype=bool)
    if symbol in num.reference_symbols():
        for port in range(2):
            keep &= ~np.isin(k, lte.crs_positions(num, cell_id, symbol, port))
    pss_at, sss_at = lte.sync_positions(num, tdd)
    if (slot, symbol) in pss_at or (slot, symbol) in sss_at:
        keep &= np.abs(k) > 36
    return keep


def serving_symbols(cell, captures, slots, first_slot=0, mode=equalizer.MODE_MMSE, schedule=None):
    """equalized elements of every downlink symbol of a seeded serving cell, loops frozen

    A data symbol uses the channel interpolated between the reference symbols around it, or the
    last valid estimate when the following one is invalid or masked, or the following estimate
    alone when the one before was invalid. The noise is P 10^(-SINR/10), with P the pilot power
    of the estimate the symbol takes last and SINR that of the latest measured record released by
    the end of that estimate's own reference window.
    """
    num = cell.num
    references = num.reference_symbols()
    active = lte.downlink_symbols(num, cell.tdd, 1)
    symbols = []
    for count in range(slots):
        slot = (first_slot + count) % lte.SLOTS_PER_FRAME
        if not cell.mask >> (slot // 2) & 1:
            continue
        for symbol in range(num.symbols_per_slot):
            if not active[slot, symbol]:
                continue
            spectra, invalid, start, _ = cell.window(captures, count, symbol)
            entry = {"count": count, "slot": slot, "symbol": symbol, "end": start + num.n_fft,
                     "spectra": spectra, "invalid": invalid, "estimate": None}
            if symbol in references and not invalid:
                entry["estimate"] = reference_estimate(num, cell, spectra, slot, symbol)
            symbols.append(entry)

    by_position = {(s["count"], s["symbol"]): s for s in symbols}
    results = []
    last_valid = None
    half = num.n_fft // 2
    k_all = num.subcarriers()
    for entry in symbols:
        count, symbol = entry["count"], entry["symbol"]
        if symbol in references:
            if entry["estimate"] is not None:
                last_valid = entry
            if last_valid is None:
                continue
            channel, power = last_valid["estimate"]
            decided = last_valid["end"]
        else:
            if last_valid is None:
                continue
            before = by_position.get((count, max(r for r in references if r < symbol)))
            if symbol < references[-1]:
                after = by_position.get((count, references[-1]))
            else:
                after = by_position.get((count + 1, references[0]))
            if after is None or after["estimate"] is None:
                channel, power = last_valid["estimate"]
                decided = last_valid["end"]
            elif before is not None and before["estimate"] is not None:
                start_channel, _ = before["estimate"]
                end_channel, power = after["estimate"]
                channel = start_channel + interpolation_weight(num, symbol) * (end_channel - start_channel)
                decided = after["end"]
            else:
                channel, power = after["estimate"]
                decided = after["end"]
        noise = power * 10 ** (-latest_sinr(schedule, decided) / 10)
        received = np.stack([spectrum[k_all + half] for spectrum in entry["spectra"]])
        estimates, sinr = equalizer.equalize(received, channel, noise, mode)
        results.append({"count": count, "slot": entry["slot"], "symbol": symbol, "k": k_all,
                        "estimates": estimates, "sinr": sinr, "invalid": entry["invalid"], "noise": noise})
    return results, None

import numpy as np

from . import chanest, equalizer, lte


def serving_symbols(cell, captures, slots, first_slot=0, mode=equalizer.MODE_MMSE):
    """equalized elements of every downlink symbol of a seeded serving cell, loops frozen"""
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
            spectra, invalid, _, useful = cell.window(captures, count, symbol)
            entry = {"count": count, "slot": slot, "symbol": symbol, "time": useful,
                     "spectra": spectra, "invalid": invalid, "channel": None}
            if symbol in references and not invalid:
                channel = np.zeros((2, 2, num.num_subcarriers), dtype=complex)
                for antenna in range(2):
                    for port in range(2):
                        k, values = chanest.ls_pilots(spectra[antenna], num, cell.cell_id, slot, symbol,
                                                      port, cell.codes)
                        channel[antenna, port] = equalizer.full_channel(num, k, values)
                entry["channel"] = channel
            symbols.append(entry)

    noise = None
    for start in range(0, len(symbols)):
        entry = symbols[start]
        if entry["symbol"] == references[-1] and not entry["invalid"]:
            pair = [s for s in symbols if s["count"] == entry["count"] and s["symbol"] in references]
            if len(pair) == 2 and not pair[0]["invalid"]:
                meas = chanest.measure_slot(num, cell.cell_id, entry["slot"],
                                            [p["spectra"] for p in pair], cell.codes, chanest.EstimatorParams())
                noise = meas["noise"]
                break

    def next_reference(entry):
        if entry["symbol"] < references[1]:
            return entry["count"], references[1]
        return entry["count"] + 1, references[0]

    def previous_reference(entry):
        if entry["symbol"] > references[0]:
            return entry["count"], references[0] if entry["symbol"] <= references[1] else references[1]
        return entry["count"] - 1, references[1]

    results = []
    last_valid = None
    half = num.n_fft // 2
    k_all = num.subcarriers()
    for position, entry in enumerate(symbols):
        if entry["channel"] is not None:
            last_valid = entry
        # only the reference symbol right after this one counts; a masked one is not in the list
        wanted = next_reference(entry)
        following = next((s for s in symbols[position + 1:]
                          if (s["count"], s["symbol"]) == wanted), None)
        if last_valid is None:
            continue
        if entry["channel"] is not None:
            channel = entry["channel"]
        elif entry["symbol"] in references:
            channel = last_valid["channel"]
        elif following is not None and following["channel"] is not None:
            if (last_valid["count"], last_valid["symbol"]) == previous_reference(entry):
                channel = equalizer.time_interpolate(last_valid["channel"], following["channel"],
                                                     last_valid["time"], following["time"], entry["time"])
            else:
                # the reference before was not valid, so the following estimate is used alone
                channel = following["channel"]
        else:
            channel = last_valid["channel"]
        received = np.stack([spectrum[k_all + half] for spectrum in entry["spectra"]])
        estimates, sinr = equalizer.equalize(received, channel, noise, mode)
        results.append({"count": entry["count"], "slot": entry["slot"], "symbol": entry["symbol"],
                        "k": k_all, "estimates": estimates, "sinr": sinr, "invalid": entry["invalid"]})
    return results, noise

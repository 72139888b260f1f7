import numpy as np

from . import chanest

TAPS = 64
BEFORE = 8


def cir_taps(num, meas):
    """the four CIRs q = 2 antenna + port of a measured slot, all M taps, tap 0 at the cell's timing"""
    references = range(len(num.reference_symbols()))
    taps = []
    for antenna in range(2):
        for port in range(2):
            k = np.concatenate([meas["ls"][(reference, antenna, port)][0] for reference in references])
            values = np.concatenate([meas["ls"][(reference, antenna, port)][1] for reference in references])
            taps.append(chanest.cir(num, k, values))
    return taps


def lines(num, fields, meas):
    """one slot's expected snapshot as text, empty when the slot has no first path"""
    if meas is None or meas["first_path"] is None:
        return []
    first_path = meas["first_path"]["timing"]
    text = [f"snapshot {fields['carrier']} {fields['cell_id']} {fields['last_index']} {first_path:.6f} "
            f"{num.cir_points}"]
    for taps in cir_taps(num, meas):
        text.append(" ".join(f"{value.real:.6e} {value.imag:.6e}" for value in taps))
    return text

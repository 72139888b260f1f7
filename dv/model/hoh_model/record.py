import numpy as np

from . import lte

# fields of hoh_rec_w0_t..w7_t from the least significant bit up
WORDS = (
    (("seq_number", 16), ("cell_id", 9), ("carrier", 1), ("entry", 3), ("reserved_cell", 3),
     ("slot", 5), ("reserved_slot", 3), ("lock", 2), ("extended_cp", 1), ("tdd", 1),
     ("reserved0", 4), ("flags", 8), ("bw", 3), ("reserved1", 5)),
    (("frame_start", 48), ("frame_frac", 8), ("reserved_w1", 8)),
    (("pps_count", 32), ("pps_phase", 8), ("reserved_w2", 24)),
    (("pps_offset", 48), ("reserved_w3", 16)),
    (("freq_offset", 32), ("freq_word", 32)),
    (("rs_power", 16), ("noise", 16), ("sinr", 16), ("delay_spread", 16)),
    (("timing_error", 16), ("freq_error", 16), ("reserved_w6", 32)),
    (("last_index", 48), ("reserved_w7", 16)),
)
SIGNED = {"pps_offset", "freq_offset", "rs_power", "noise", "sinr", "timing_error", "freq_error"}
(FLAG_INVALID, FLAG_DEADLINE, FLAG_NO_MEAS, FLAG_TIMING_VALID, FLAG_FREQ_VALID, FLAG_PPS_VALID,
 FLAG_EARLIER_SET) = range(7)

# scoreboard tolerances against the model, in field units
TOLERANCE = {
    "frame_frac_total": 16,
    "freq_offset": 656,
    "rs_power": 256,
    "noise": 384,
    "sinr": 384,
    "delay_spread": 64,
    "timing_error": 16,
    "freq_error": 656,
}
EXACT = ("cell_id", "carrier", "entry", "slot", "extended_cp", "tdd", "bw", "pps_count",
         "pps_phase", "last_index")


def saturate(value, width, signed):
    if signed:
        low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    else:
        low, high = 0, (1 << width) - 1
    return int(min(max(int(value), low), high))


def pack(fields):
    data = bytearray()
    for word in WORDS:
        value = 0
        shift = 0
        for name, width in word:
            raw = int(fields.get(name, 0)) & ((1 << width) - 1)
            value |= raw << shift
            shift += width
        assert shift == 64, word
        data += value.to_bytes(8, "little")
    return bytes(data)


def unpack(data):
    fields = {}
    for number, word in enumerate(WORDS):
        value = int.from_bytes(data[8 * number:8 * number + 8], "little")
        shift = 0
        for name, width in word:
            raw = (value >> shift) & ((1 << width) - 1)
            if name in SIGNED and raw >> (width - 1):
                raw -= 1 << width
            fields[name] = raw
            shift += width
    return fields


def timing_fields(timing):
    """native index modulo 2^48 and 8-bit fraction, rounded to the nearest 1/256"""
    code = int(np.round(timing * 256))
    return (code >> 8) % (1 << 48), code & 0xFF


def compare(expected, actual, tolerance=None):
    """list of (field, expected, actual) that differ beyond tolerance"""
    tolerance = TOLERANCE if tolerance is None else tolerance
    faults = []
    for name in EXACT:
        if expected.get(name) != actual.get(name):
            faults.append((name, expected.get(name), actual.get(name)))
    if expected.get("lock") != actual.get("lock"):
        faults.append(("lock", expected.get("lock"), actual.get("lock")))
    both_timing = (expected["flags"] >> FLAG_TIMING_VALID) & (actual["flags"] >> FLAG_TIMING_VALID) & 1
    if expected["flags"] & 0x7F != actual["flags"] & 0x7F:
        faults.append(("flags", expected["flags"], actual["flags"]))
    total_expected = (expected["frame_start"] << 8) + expected["frame_frac"]
    total_actual = (actual["frame_start"] << 8) + actual["frame_frac"]
    if abs(total_expected - total_actual) > tolerance["frame_frac_total"]:
        faults.append(("frame_start", total_expected, total_actual))
    if expected["pps_offset"] - expected["frame_start"] != actual["pps_offset"] - actual["frame_start"]:
        faults.append(("pps_offset", expected["pps_offset"], actual["pps_offset"]))
    for name in ("freq_offset", "rs_power", "noise", "sinr", "delay_spread", "freq_error"):
        if abs(expected[name] - actual[name]) > tolerance[name]:
            faults.append((name, expected[name], actual[name]))
    word_difference = (expected["freq_word"] - actual["freq_word"]) % (1 << 32)
    word_tolerance = tolerance["freq_offset"] / 65536 * (1 << 32) / lte.BANDWIDTHS[expected["bw"]][1]
    if min(word_difference, (1 << 32) - word_difference) > word_tolerance:
        faults.append(("freq_word", expected["freq_word"], actual["freq_word"]))
    if both_timing and abs(expected["timing_error"] - actual["timing_error"]) > tolerance["timing_error"]:
        faults.append(("timing_error", expected["timing_error"], actual["timing_error"]))
    return faults

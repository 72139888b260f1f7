import numpy as np

SUBCARRIER_HZ = 15_000
SLOTS_PER_FRAME = 20
SUBFRAMES_PER_FRAME = 10
PSS_ROOTS = (25, 29, 34)
SEARCH_RATE = 1_920_000
SEARCH_HALF_FRAME = 9600
MAX_RESOURCE_BLOCKS = 100

# bandwidth code as in hoh_bw_e: (name, N, resource blocks, CIR points M, CIR step D)
BANDWIDTHS = {
    0: ("1.4", 128, 6, 128, 1),
    1: ("3", 256, 15, 128, 2),
    2: ("5", 512, 25, 128, 4),
    3: ("10", 1024, 50, 256, 4),
    4: ("15", 1536, 75, 512, 3),
    5: ("20", 2048, 100, 512, 4),
}
BW_BY_NAME = {value[0]: code for code, value in BANDWIDTHS.items()}

# tdd uplink-downlink configurations: D downlink, S special, U uplink
TDD_CONFIGS = {
    0: "DSUUUDSUUU",
    1: "DSUUDDSUUD",
    2: "DSUDDDSUDD",
    3: "DSUUUDDDDD",
    4: "DSUUDDDDDD",
    5: "DSUDDDDDDD",
    6: "DSUUUDSUUD",
}
DWPTS_SYMBOLS = 3


def bw_code(bandwidth):
    if isinstance(bandwidth, str):
        return BW_BY_NAME[bandwidth]
    return int(bandwidth)


class Numerology:
    def __init__(self, bandwidth, extended_cp=False):
        self.bw = bw_code(bandwidth)
        self.name, self.n_fft, self.n_rb, self.cir_points, self.cir_step = BANDWIDTHS[self.bw]
        self.extended_cp = bool(extended_cp)
        self.fs = self.n_fft * SUBCARRIER_HZ
        self.slot_samples = self.n_fft * 15 // 2
        self.frame_samples = self.slot_samples * SLOTS_PER_FRAME
        self.symbols_per_slot = 6 if self.extended_cp else 7
        if self.extended_cp:
            self.cp = [self.n_fft // 4] * 6
        else:
            self.cp = [self.n_fft * 10 // 128] + [self.n_fft * 9 // 128] * 6
        self.symbol_start = np.concatenate(([0], np.cumsum([c + self.n_fft for c in self.cp])[:-1]))
        self.num_subcarriers = 12 * self.n_rb
        self.decimation = self.n_fft // 128

    def useful_start(self, slot, symbol):
        return slot * self.slot_samples + int(self.symbol_start[symbol]) + self.cp[symbol]

    def cp_start(self, slot, symbol):
        return slot * self.slot_samples + int(self.symbol_start[symbol])

    def reference_symbols(self):
        return (0, self.symbols_per_slot - 3)

    def subcarriers(self):
        half = self.num_subcarriers // 2
        return np.concatenate((np.arange(-half, 0), np.arange(1, half + 1)))

    def re_to_k(self, re_index):
        re_index = np.asarray(re_index)
        half = self.num_subcarriers // 2
        return np.where(re_index < half, re_index - half, re_index - half + 1)

    def k_to_bin(self, k):
        return np.mod(k, self.n_fft)


def sync_positions(num, tdd):
    """(slot, symbol) of the pss and sss for half-frames 0 and 1."""
    last = num.symbols_per_slot - 1
    if tdd:
        pss = [(2, 2), (12, 2)]
        sss = [(1, last), (11, last)]
    else:
        pss = [(0, last), (10, last)]
        sss = [(0, last - 1), (10, last - 1)]
    return pss, sss


def downlink_symbols(num, tdd, tdd_config=1):
    """boolean [slot, symbol] map of transmitted downlink symbols"""
    active = np.ones((SLOTS_PER_FRAME, num.symbols_per_slot), dtype=bool)
    if not tdd:
        return active
    pattern = TDD_CONFIGS[tdd_config]
    for subframe, kind in enumerate(pattern):
        slots = (2 * subframe, 2 * subframe + 1)
        if kind == "U":
            active[slots[0], :] = False
            active[slots[1], :] = False
        elif kind == "S":
            active[slots[0], DWPTS_SYMBOLS:] = False
            active[slots[1], :] = False
    return active


def downlink_subframe_mask(tdd, tdd_config=1):
    if not tdd:
        return (1 << SUBFRAMES_PER_FRAME) - 1
    pattern = TDD_CONFIGS[tdd_config]
    return sum(1 << subframe for subframe, kind in enumerate(pattern) if kind == "D")


# primary synchronization signal

def pss_sequence(root):
    n = np.arange(62)
    phase = np.where(n < 31, root * n * (n + 1), root * (n + 1) * (n + 2))
    return np.exp(-1j * np.pi * phase / 63)


def sync_subcarriers():
    return np.concatenate((np.arange(-31, 0), np.arange(1, 32)))


def pss_replica(root, n_fft=128):
    grid = np.zeros(n_fft, dtype=complex)
    grid[np.mod(sync_subcarriers(), n_fft)] = pss_sequence(root)
    return np.fft.ifft(grid) * np.sqrt(n_fft)


# secondary synchronization signal of the standard

def _m_sequence(taps):
    x = np.zeros(31, dtype=int)
    x[4] = 1
    for i in range(26):
        x[i + 5] = sum(x[i + t] for t in taps) % 2
    return 1 - 2 * x


S_TILDE = _m_sequence((2, 0))
C_TILDE = _m_sequence((3, 0))
Z_TILDE = _m_sequence((4, 2, 1, 0))


def sss_m0_m1(group):
    q_prime = group // 30
    q = (group + q_prime * (q_prime + 1) // 2) // 30
    m_prime = group + q * (q + 1) // 2
    m0 = m_prime % 31
    m1 = (m0 + m_prime // 31 + 1) % 31
    return m0, m1


def standard_sss(group, sector, half_frame):
    m0, m1 = sss_m0_m1(group)
    n = np.arange(31)
    s0 = S_TILDE[(n + m0) % 31]
    s1 = S_TILDE[(n + m1) % 31]
    c0 = C_TILDE[(n + sector) % 31]
    c1 = C_TILDE[(n + sector + 3) % 31]
    z1_m0 = Z_TILDE[(n + m0 % 8) % 31]
    z1_m1 = Z_TILDE[(n + m1 % 8) % 31]
    d = np.zeros(62, dtype=int)
    if half_frame == 0:
        d[0::2] = s0 * c0
        d[1::2] = s1 * c1 * z1_m0
    else:
        d[0::2] = s1 * c0
        d[1::2] = s0 * c1 * z1_m1
    return d


def candidate_index(group, half_frame):
    return 2 * group + half_frame


def candidate_split(index):
    return index // 2, index % 2


def standard_sss_tables():
    table = np.zeros((336, 62), dtype=int)
    for group in range(168):
        for half in range(2):
            table[candidate_index(group, half)] = standard_sss(group, 0, half)
    signs = np.zeros((3, 62), dtype=int)
    for sector in range(3):
        ratio = standard_sss(0, sector, 0) * standard_sss(0, 0, 0)
        # the ratio does not depend on the group or the half-frame
        check = standard_sss(97, sector, 1) * standard_sss(97, 0, 1)
        assert np.array_equal(ratio, check)
        signs[sector] = ratio
    return table, signs


def random_sss_tables(rng):
    table = 1 - 2 * rng.integers(0, 2, size=(336, 62))
    signs = 1 - 2 * rng.integers(0, 2, size=(3, 62))
    signs[0] = 1
    return table, signs


def sss_sequence(table, signs, group, sector, half_frame):
    return table[candidate_index(group, half_frame)] * signs[sector]


# cell-specific reference signals

def crs_positions(num, cell_id, symbol, port):
    """logical subcarriers of port 0 or 1 pilots in a reference symbol, in table order m"""
    v_shift = cell_id % 6
    first = symbol == 0
    if port == 0:
        v = 0 if first else 3
    else:
        v = 3 if first else 0
    m = np.arange(2 * num.n_rb)
    re_index = 6 * m + (v + v_shift) % 6
    return num.re_to_k(re_index)


def pilot_table_index(slot, reference, port, m):
    """2-bit code number of pilot m; its bits are q = 2 * index and q + 1 of the table"""
    return (4 * slot + 2 * reference + port) * (2 * MAX_RESOURCE_BLOCKS) + np.asarray(m)


PILOT_TABLE_ENTRIES = SLOTS_PER_FRAME * 2 * 2 * 2 * MAX_RESOURCE_BLOCKS


def qpsk_from_code(code):
    code = np.asarray(code)
    re = 1 - 2 * (code & 1)
    im = 1 - 2 * ((code >> 1) & 1)
    return (re + 1j * im) / np.sqrt(2)


def random_pilot_codes(rng):
    return rng.integers(0, 4, size=PILOT_TABLE_ENTRIES)


def pilot_values(codes, num, slot, reference, port):
    m = np.arange(2 * num.n_rb)
    return qpsk_from_code(codes[pilot_table_index(slot, reference, port, m)])


def pack_sequence_words(row):
    """two 32-bit table words of a 62-element +-1 sequence, bit set for -1"""
    bits = sum(1 << n for n, value in enumerate(row) if value < 0)
    return bits & 0xFFFFFFFF, bits >> 32


def pack_pilot_words(codes):
    words = np.zeros(PILOT_TABLE_ENTRIES // 16, dtype=np.uint64)
    for lane in range(16):
        words |= codes[lane::16].astype(np.uint64) << np.uint64(2 * lane)
    return words.astype(np.uint32)

import numpy as np

PHASE_STEPS = 1 << 32


def freq_word(subcarriers, n_fft):
    """word that removes an offset of the given subcarriers, 2^-32 turn per sample"""
    return int(np.round(-subcarriers / n_fft * PHASE_STEPS)) % PHASE_STEPS


def word_subcarriers(word, n_fft):
    signed = word - PHASE_STEPS if word >= PHASE_STEPS // 2 else word
    return -signed * n_fft / PHASE_STEPS


def phase(index, word, offset):
    index = np.asarray(index, dtype=object)
    return np.array([(word * int(n) + offset) % PHASE_STEPS for n in np.atleast_1d(index)], dtype=np.int64)


def rotate(samples, first_index, word, offset):
    turns = phase(first_index + np.arange(len(samples)), word, offset) / PHASE_STEPS
    return samples * np.exp(2j * np.pi * turns)


class RotatorSets:
    """old set below the effective index m, new set from m on"""

    def __init__(self, word=0, offset=0):
        self.old = (word, offset)
        self.new = (word, offset)
        self.effective = 0

    def update(self, word, effective):
        word_old, offset_old = self.new
        offset = (offset_old + (word_old - word) * effective) % PHASE_STEPS
        self.old = self.new
        self.new = (word, offset)
        self.effective = effective

    def apply(self, samples, first_index):
        index = first_index + np.arange(len(samples))
        old = rotate(samples, first_index, *self.old)
        new = rotate(samples, first_index, *self.new)
        return np.where(index < self.effective, old, new)

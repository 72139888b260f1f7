#!/usr/bin/env python3
"""Expected PSS generator bins and replicas, from a NumPy IFFT of the definition."""

import pathlib
import sys

import numpy as np

import search_model

BIN_AMPLITUDE = 1 << 14


def main():
    out = pathlib.Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "pss_gen_expected.txt", "w") as handle:
        for u in search_model.ROOTS:
            bins = search_model.pss_bins(u) * BIN_AMPLITUDE
            for value in bins:
                handle.write(f"{int(round(value.real))} {int(round(value.imag))}\n")
            for value in search_model.replica_codes(u):
                handle.write(f"{int(value.real)} {int(value.imag)}\n")


if __name__ == "__main__":
    main()

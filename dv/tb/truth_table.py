#!/usr/bin/env python3
"""Flattens the generator's truth.json into truth.txt, one line per carrier and per planted cell."""
import argparse
import json
import math
import os


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run", help="folder holding truth.json")
    args = parser.parse_args()

    with open(os.path.join(args.run, "truth.json")) as handle:
        truth = json.load(handle)
    lines = []
    for carrier in truth["carriers"]:
        lines.append(f"carrier {carrier['carrier']} {carrier['bandwidth']} {carrier['start_index']} "
                     f"{carrier['length']} {int(carrier['extended_cp'])} {carrier['snr_db']:.6f}")
        for cell in carrier["cells"]:
            # index and fraction apart, so the fraction keeps its precision near the index wrap
            first_path = cell["timing"] - carrier["start_index"] + min(delay for delay, _ in cell["taps"])
            whole = math.floor(first_path)
            lines.append(f"cell {carrier['carrier']} {cell['cell_id']} {int(cell['extended_cp'])} {int(cell['tdd'])} "
                         f"{cell['tdd_config']} {(carrier['start_index'] + whole) % (1 << 48)} {first_path - whole:.6f} "
                         f"{cell['freq_offset']:.6f} "
                         f"{cell['power_db']:.6f} {cell['snr_re_db']:.6f} {int(cell['serving'])}")
    with open(os.path.join(args.run, "truth.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()

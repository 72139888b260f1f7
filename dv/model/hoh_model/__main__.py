import argparse
import json
import os
import sys

import numpy as np

from . import equalizer, ingress, lte, receiver, snapshot, track, waveform


def load_scenario(text):
    if os.path.exists(text):
        with open(text) as handle:
            return json.load(handle)
    return json.loads(text)


def load_run(folder):
    with open(os.path.join(folder, "truth.json")) as handle:
        truth = json.load(handle)
    return truth, waveform.load_streams(folder)


def carrier_captures(truth, streams, carrier):
    info = truth["carriers"][carrier]
    return info, [ingress.CaptureStream(**{name: streams[2 * carrier + antenna][name]
                                           for name in ("re", "im", "overflow", "present")},
                                        start_index=info["start_index"]) for antenna in range(2)]


def command_waveform(args):
    scenario = load_scenario(args.scenario)
    streams, truth, grids = waveform.generate(scenario)
    waveform.write_outputs(args.out, streams, truth, grids)
    print(f"waveform: {len(streams)} streams, {sum(len(c['cells']) for c in truth['carriers'])} cells in {args.out}")


# Search and the decimator are imported where they are used, because SciPy takes longer to import
# than a short run takes to model.
def command_search(args):
    from . import decim, search

    half_frames = search.HALF_FRAMES_RESET if args.half_frames is None else args.half_frames
    threshold = search.DETECT_THRESHOLD_RESET if args.threshold is None else args.threshold
    truth, streams = load_run(args.run)
    info, captures = carrier_captures(truth, streams, args.carrier)
    samples = np.stack([capture.samples for capture in captures])
    invalid = captures[0].invalid | captures[1].invalid
    positions, decimated, spoiled = decim.decimate_positions(samples, invalid, info["start_index"], info["bandwidth"])
    factor = lte.Numerology(info["bandwidth"]).decimation
    if args.first_index is None:
        first = search.first_cycle_column(int(positions[0]))
    else:
        first = args.first_index // factor - int(positions[0])
    peaks, _ = search.search(decimated, spoiled, first, half_frames, threshold, int(positions[0]),
                             info["bandwidth"])
    for peak in peaks:
        peak["index"] = int(peak.pop("search_index")) * factor
        peak["metric_code"] = min(int(np.round(peak["metric"] * (1 << 20))), (1 << 24) - 1)
        peak["position"] = int(peak["position"])
    with open(os.path.join(args.run, f"peaks_c{args.carrier}.json"), "w") as handle:
        json.dump(peaks, handle, indent=1)
    print(f"search: {len(peaks)} peaks")


def scenario_pps(folder, carrier):
    """PPS captures that a test plans in pps.json, as [carrier, index, phase, count], oldest first"""
    path = os.path.join(folder, "pps.json")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        planned = json.load(handle)
    captures = [{"index": index, "phase": phase, "count": count}
                for owner, index, phase, count in planned if owner == carrier]
    return captures or None


def scenario_late(folder, carrier):
    """slots that a test makes late in late.json, as [carrier, entry, slot count], by entry"""
    path = os.path.join(folder, "late.json")
    late = {}
    if os.path.exists(path):
        with open(path) as handle:
            for owner, entry, count in json.load(handle):
                if owner == carrier:
                    late.setdefault(entry, set()).add(count)
    return late


def scenario_seeds(folder, carrier):
    """seeds that a test moves off the truth in seed.json, as [carrier, entry, timing offset in samples,
    frequency offset in subcarriers, first slot count from the first frame], by entry"""
    path = os.path.join(folder, "seed.json")
    seeds = {}
    if os.path.exists(path):
        with open(path) as handle:
            for owner, entry, timing, offset, first_count in json.load(handle):
                if owner == carrier:
                    seeds[entry] = (timing, offset, first_count)
    return seeds


def command_track(args):
    truth, streams = load_run(args.run)
    info, captures = carrier_captures(truth, streams, args.carrier)
    rng = np.random.default_rng(args.seed)
    pps_captures = scenario_pps(args.run, args.carrier)
    late = scenario_late(args.run, args.carrier)
    seeds = scenario_seeds(args.run, args.carrier)
    output = []
    snapshots = []
    for entry, cell_truth in enumerate(info["cells"]):
        num = lte.Numerology(info["bandwidth"], cell_truth["extended_cp"])
        first_frame = info["start_index"] + (cell_truth["timing"] - info["start_index"]) % num.frame_samples
        timing_offset, freq_offset, first_count = seeds.get(entry, (0.0, 0.0, 0))
        # a cell whose first slot lies later is tracked from the start of that slot
        seed_timing = (first_frame + first_count * num.slot_samples + timing_offset
                       + rng.uniform(-args.seed_error, args.seed_error))
        params = track.TrackParams(backoff=args.backoff)
        cell = track.CellState(num, cell_truth["cell_id"], seed_timing, cell_truth["freq_offset"] + freq_offset,
                               cell_truth["pilot_codes"], tdd=cell_truth["tdd"],
                               tdd_config=cell_truth["tdd_config"], subframe_mask=args.mask,
                               carrier=args.carrier, entry=entry, params=params)
        slots = min(args.slots, int((info["start_index"] + info["length"] - first_frame) // num.slot_samples)
                    - 1 - first_count)
        for result in track.track(cell, captures, slots, first_slot=first_count % lte.SLOTS_PER_FRAME,
                                  pps_captures=pps_captures, late_slots=late.get(entry, ()),
                                  unmeasured=args.unmeasured):
            output.append({"entry": entry, "slot_count": result["slot_count"], "fields": result["fields"],
                           "record": result["record"].hex(), "lock": result["lock"]})
            if args.snapshots:
                snapshots += snapshot.lines(num, result["fields"], result["meas"])
    with open(os.path.join(args.run, f"{args.records}_c{args.carrier}.json"), "w") as handle:
        json.dump(output, handle, indent=1)
    with open(os.path.join(args.run, f"{args.records}_c{args.carrier}.hex"), "w") as handle:
        for item in output:
            data = bytes.fromhex(item["record"])
            handle.writelines(f"{int.from_bytes(data[8 * w:8 * w + 8], 'little'):016x}\n" for w in range(8))
    if args.snapshots:
        with open(os.path.join(args.run, f"snapshots_c{args.carrier}.txt"), "w") as handle:
            handle.writelines(line + "\n" for line in snapshots)
    print(f"track: {len(output)} records")


def command_receiver(args):
    truth, streams = load_run(args.run)
    info, captures = carrier_captures(truth, streams, 0)
    cell_truth = info["cells"][0]
    num = lte.Numerology(info["bandwidth"], cell_truth["extended_cp"])
    first_frame = info["start_index"] + (cell_truth["timing"] - info["start_index"]) % num.frame_samples
    slots = min(args.slots, int((info["start_index"] + info["length"] - first_frame) // num.slot_samples) - 1)

    def seeded():
        return track.CellState(num, cell_truth["cell_id"], first_frame, cell_truth["freq_offset"],
                               cell_truth["pilot_codes"], tdd=cell_truth["tdd"], tdd_config=cell_truth["tdd_config"],
                               subframe_mask=args.mask)

    records = [{"fields": result["fields"]} for result in track.track(seeded(), captures, slots)]
    mode = equalizer.MODE_MRC if args.mode == "mrc" else equalizer.MODE_MMSE
    layers = 1 if mode == equalizer.MODE_MRC else 2
    results, _ = receiver.serving_symbols(seeded(), captures, slots, mode=mode,
                                          schedule=receiver.sinr_schedule(num, records))
    sent = np.load(os.path.join(args.run, "grids.npz"))[f"grid_c0_id{cell_truth['cell_id']}"]
    half = num.n_fft // 2
    lines = []
    for result in results:
        grid = sent[result["count"] // lte.SLOTS_PER_FRAME, result["slot"], result["symbol"]]
        data = receiver.data_mask(num, cell_truth["cell_id"], cell_truth["tdd"], result["slot"], result["symbol"],
                                  result["k"])
        # the estimates as the stream carries them, rounded and saturated at 16 bits
        re, im, codes = equalizer.output_codes(result["estimates"], result["sinr"])
        lines.append(f"symbol {result['count']} {result['slot']} {result['symbol']} {int(result['invalid'])} "
                     f"{mode} {len(result['k'])}")
        for n, k in enumerate(result["k"]):
            values = [grid[port, k + half] if port < layers else 0j for port in range(2)]
            estimates = [complex(re[layer][n], im[layer][n]) / equalizer.UNIT if layer < layers else 0j
                         for layer in range(2)]
            sinr = [int(codes[layer][n]) if layer < layers else 0 for layer in range(2)]
            lines.append(f"{k} {int(data[n])} {values[0].real:.6f} {values[0].imag:.6f} {values[1].real:.6f} "
                         f"{values[1].imag:.6f} {estimates[0].real:.6f} {estimates[0].imag:.6f} "
                         f"{estimates[1].real:.6f} {estimates[1].imag:.6f} {sinr[0]} {sinr[1]}")
    with open(os.path.join(args.run, "elements_c0.txt"), "w") as handle:
        handle.writelines(line + "\n" for line in lines)
    print(f"receiver: {len(results)} symbols")


def command_fft(args):
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, f"fft{args.size}.txt"), "w") as handle:
        for _ in range(args.count):
            samples = rng.integers(-32768, 32768, size=(args.size, 2))
            spectrum = np.fft.ifft(samples[:, 0] + 1j * samples[:, 1]) if args.inverse else \
                np.fft.fft(samples[:, 0] + 1j * samples[:, 1])
            for value, (re, im) in zip(spectrum, samples):
                handle.write(f"{re} {im} {value.real:.6f} {value.imag:.6f}\n")
    print(f"fft: {args.count} blocks of {args.size} in {args.out}")


def command_decim(args):
    from . import decim

    num = lte.Numerology(args.bandwidth)
    figures = decim.response_figures(decim.stages(args.bandwidth), num.fs)
    taps = [{"factor": factor, "taps": coefficients.tolist()} for factor, coefficients in decim.stages(args.bandwidth)]
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, f"decim_bw{num.bw}.json"), "w") as handle:
        json.dump({"figures": figures, "stages": taps}, handle, indent=1)
    print(f"decim: ripple {figures['ripple_db']:.3f} dB, alias rejection {figures['alias_rejection_db']:.1f} dB")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="hoh_model")
    commands = parser.add_subparsers(dest="command", required=True)

    sub = commands.add_parser("waveform", help="streams, truth and tables of a scenario")
    sub.add_argument("scenario", help="scenario file or inline JSON")
    sub.add_argument("out")
    sub.set_defaults(handler=command_waveform)

    sub = commands.add_parser("search", help="expected peak list of one carrier")
    sub.add_argument("run")
    sub.add_argument("--carrier", type=int, default=0)
    sub.add_argument("--half-frames", type=int, help="half-frames summed, the reset value if not given")
    sub.add_argument("--threshold", type=float, help="detection threshold, the reset value if not given")
    sub.add_argument("--first-index", type=int, help="native index of the cycle's first window")
    sub.set_defaults(handler=command_search)

    sub = commands.add_parser("track", help="expected records of seeded cells")
    sub.add_argument("run")
    sub.add_argument("--carrier", type=int, default=0)
    sub.add_argument("--slots", type=int, default=40)
    sub.add_argument("--seed", type=int, default=1)
    sub.add_argument("--seed-error", type=float, default=0.0)
    sub.add_argument("--backoff", type=int, default=0)
    sub.add_argument("--snapshots", action="store_true", help="also the CIR snapshot of every measured slot")
    sub.add_argument("--mask", type=lambda text: int(text, 0), help="downlink subframe mask instead of the duplex's")
    sub.add_argument("--unmeasured", type=int, default=0, help="first slots of each cell made without windows")
    sub.add_argument("--records", default="records", help="name of the record files before _c<carrier>")
    sub.set_defaults(handler=command_track)

    sub = commands.add_parser("receiver", help="expected equalized elements of the serving cell")
    sub.add_argument("run")
    sub.add_argument("--slots", type=int, default=4)
    sub.add_argument("--mode", choices=("mmse", "mrc"), default="mmse")
    sub.add_argument("--mask", type=lambda text: int(text, 0), help="downlink subframe mask instead of the duplex's")
    sub.set_defaults(handler=command_receiver)

    sub = commands.add_parser("fft", help="random full-scale blocks with NumPy transforms")
    sub.add_argument("out")
    sub.add_argument("--size", type=int, default=2048)
    sub.add_argument("--count", type=int, default=4)
    sub.add_argument("--seed", type=int, default=1)
    sub.add_argument("--inverse", action="store_true")
    sub.set_defaults(handler=command_fft)

    sub = commands.add_parser("decim", help="decimator stages and response figures")
    sub.add_argument("bandwidth")
    sub.add_argument("out")
    sub.set_defaults(handler=command_decim)

    args = parser.parse_args(argv)
    args.handler(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())

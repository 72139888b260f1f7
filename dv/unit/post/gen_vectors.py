#!/usr/bin/env python3
"""Input beats and expected elements for the post-FFT testbench.

The expected elements are computed here from the definitions in doc/post_fft.rst with NumPy, in
floating point, and never from the design.
"""
import argparse
import pathlib

import numpy as np

JOB = {"track": 0, "data": 1, "sss": 2, "pss": 3, "cir": 5, "replica": 6}
KIND = {"pss": 0, "sss": 1, "pilot": 2, "data": 3, "tap": 4}
SIZES = {128: 0, 256: 1, 512: 2, 1024: 3, 2048: 4, 1536: 5}
RESOURCE_BLOCKS = {128: 6, 256: 15, 512: 25, 1024: 50, 1536: 75, 2048: 100}
TURN = 2 ** 32
INDEX_SPAN = 2 ** 48
NUM_CELLS = 16


def crs_subcarriers(n_rb, cell_id, symbol, extended, port):
    """logical k of the cell-specific reference signal, 3GPP TS 36.211 section 6.10.1.2"""
    symbols = 6 if extended else 7
    if symbol == 0:
        v = 0 if port == 0 else 3
    elif symbol == symbols - 3:
        v = 3 if port == 0 else 0
    else:
        return set()
    shift = cell_id % 6
    standard = 6 * np.arange(2 * n_rb) + (v + shift) % 6
    half = 6 * n_rb
    return set(int(x) for x in np.where(standard < half, standard - half, standard - half + 1))


def wanted(job, n, cell_id):
    """(k, kind, port) of every element the job keeps"""
    kind = job["type"]
    keep = {}
    if job["inverse"]:
        return {b: (KIND["tap"], 0) for b in range(n)}
    n_rb = RESOURCE_BLOCKS[n]
    band = [k for k in range(-6 * n_rb, 6 * n_rb + 1) if k != 0]
    pilots = {}
    for port in (0, 1):
        for k in crs_subcarriers(n_rb, cell_id, job["symbol"], job["extended"], port):
            pilots[k] = port
    if kind == "pss":
        keep = {k: (KIND["pss"], 0) for k in range(-31, 32) if k != 0}
    elif kind == "sss":
        keep = {k: (KIND["sss"], 0) for k in range(-32, 33) if k != 0}
    elif kind == "track":
        keep = {k: (KIND["pilot"], port) for k, port in pilots.items()}
    elif kind == "data":
        keep = {k: ((KIND["pilot"], pilots[k]) if k in pilots else (KIND["data"], 0)) for k in band}
    return keep


def expected_elements(job, bins, cell_id):
    """elements in output order (bin order), values at the output exponent"""
    n = bins.size
    keep = wanted(job, n, cell_id)
    out = []
    if job["inverse"]:
        for b in range(n):
            out.append((b % 2, KIND["tap"], 0, b, bins[b].real, bins[b].imag))
        return out
    ifo = job["ifo"]
    common = np.exp(-2j * np.pi * ifo * (job["start"] % n) / n)
    for b in range(n):
        k = (b - ifo + n // 2) % n - n // 2
        if k not in keep:
            continue
        ramp = np.exp(2j * np.pi * ((k * job["ramp"]) % TURN) / TURN)
        value = bins[b] * common * ramp / 2.0
        kind, port = keep[k]
        out.append((b % 2, kind, port, k, value.real, value.imag))
    return out


def random_bins(rng, n, rms=7000.0):
    values = rng.normal(0, rms, n) + 1j * rng.normal(0, rms, n)
    return np.clip(np.round(values.real), -32768, 32767) + 1j * np.clip(np.round(values.imag), -32768, 32767)


def quantize(spectrum):
    """block floating point as the transform delivers it: 16-bit mantissas and one exponent"""
    peak = max(np.max(np.abs(spectrum.real)), np.max(np.abs(spectrum.imag)))
    exponent = int(np.ceil(np.log2(peak / 32000.0)))
    mantissa = np.round(spectrum / 2.0 ** exponent)
    return mantissa, exponent


def make_job(rng, cells, n, kind, ifo=0, start=None, ramp=None, symbol=None, extended=None, entry=None,
             inverse=False, gap=0):
    return {
        "type": kind,
        "size": n,
        "inverse": inverse,
        "ifo": ifo,
        "start": int(rng.integers(0, INDEX_SPAN)) if start is None else start,
        "ramp": int(rng.integers(0, TURN)) if ramp is None else ramp,
        "symbol": int(rng.integers(0, 7)) if symbol is None else symbol,
        "extended": bool(rng.integers(0, 2)) if extended is None else extended,
        "entry": int(rng.integers(0, NUM_CELLS)) if entry is None else entry,
        "exponent": int(rng.integers(-8, 9)),
        "gap": gap,
        "reset": -1,
    }


def case_shift(rng, cells):
    jobs = []
    for n in SIZES:
        for ifo in range(-2, 3):
            for kind in ("pss", "sss", "data"):
                jobs.append((make_job(rng, cells, n, kind, ifo=ifo, gap=int(rng.integers(0, 3))), None))
    return jobs


def case_half(rng, cells):
    """a total offset of exactly half a subcarrier, corrected as IFO 0 with FFO +0.5 and as IFO 1
    with FFO -0.5; both must give the same elements"""
    jobs = []
    for n in (128, 1536, 2048):
        n_rb = RESOURCE_BLOCKS[n]
        for trial in range(2):
            spectrum = np.zeros(n, dtype=complex)
            k = np.concatenate((np.arange(-6 * n_rb, 0), np.arange(1, 6 * n_rb + 1)))
            spectrum[k % n] = (rng.choice([-1, 1], k.size) + 1j * rng.choice([-1, 1], k.size))
            symbol = np.fft.ifft(spectrum) * n
            start = int(rng.integers(0, 2 ** 40))
            ramp = int(rng.integers(0, TURN))
            index = start + np.arange(n)
            received = symbol * np.exp(2j * np.pi * 0.5 * index / n)
            split = []
            for ifo, ffo in ((0, 0.5), (1, -0.5)):
                derotated = received * np.exp(-2j * np.pi * ffo * index / n)
                mantissa, exponent = quantize(np.fft.fft(derotated))
                job = make_job(rng, cells, n, "data", ifo=ifo, start=start, ramp=ramp, symbol=1,
                               gap=int(rng.integers(0, 2)))
                job["exponent"] = exponent
                split.append((job, mantissa))
            first = expected_elements(split[0][0], split[0][1] * 2.0 ** split[0][0]["exponent"], 0)
            second = expected_elements(split[1][0], split[1][1] * 2.0 ** split[1][0]["exponent"], 0)
            a = {e[3]: complex(e[4], e[5]) for e in first}
            b = {e[3]: complex(e[4], e[5]) for e in second}
            assert a.keys() == b.keys()
            step = 2.0 ** max(job[0]["exponent"] for job in split)
            assert max(abs(a[k] - b[k]) for k in a) < step, "the two splits disagree in the model"
            jobs.extend(split)
    return jobs


def case_pilots(rng, cells):
    jobs = []
    identities = [0, 1, 2, 3, 4, 5, 137, 503]
    for index, cell_id in enumerate(identities):
        cells[index] = cell_id
    for n in (128, 1536, 2048):
        for index, cell_id in enumerate(identities):
            for extended in (False, True):
                second = 3 if extended else 4
                for symbol in (0, second, 1):
                    for kind in ("track", "data"):
                        ifo = int(rng.integers(-2, 3))
                        jobs.append((make_job(rng, cells, n, kind, ifo=ifo, symbol=symbol, extended=extended,
                                              entry=index), None))
    return jobs


def case_inverse(rng, cells):
    jobs = []
    for n in (128, 256, 512, 128, 512, 256):
        kind = "cir" if n != 128 else "replica"
        jobs.append((make_job(rng, cells, n, kind, inverse=True), None))
    return jobs


def case_mixed(rng, cells):
    jobs = []
    sizes = list(SIZES)
    for index in range(40):
        inverse = rng.random() < 0.25
        if inverse:
            n = int(rng.choice([128, 256, 512]))
            kind = "cir"
        else:
            n = int(rng.choice(sizes))
            kind = str(rng.choice(["track", "data", "pss", "sss"]))
        job = make_job(rng, cells, n, kind, ifo=int(rng.integers(-32, 32)), inverse=inverse,
                       gap=int(rng.choice([0, 0, 0, 1, 5])))
        if index == 17:
            # reset in the middle of a job, after the previous job has left the unit
            job["gap"] = 80
            job["reset"] = int(rng.integers(2, n // 2 - 1))
        if index == 18:
            # the next job starts in the first cycle after the reset
            job["gap"] = 0
        jobs.append((job, None))
    return jobs


def case_wrap(rng, cells):
    """window starts on both sides of the 2^48 index wrap and after later wraps, given in continuous
    time; the stimulus carries the start modulo 2^48 and the wraps modulo 3"""
    jobs = []
    for wraps, offset in ((1, -1536 - 700), (1, 0), (1, 200), (1, 1535), (2, 333), (3, 1024), (4, 77)):
        start = wraps * INDEX_SPAN + offset
        for ifo in (1, -1, 2, -2, 4, -5, 31, 3):
            kind = str(rng.choice(["pss", "sss", "data"]))
            jobs.append((make_job(rng, cells, 1536, kind, ifo=ifo, start=start, gap=int(rng.integers(0, 3))),
                         None))
    for n in (128, 2048):
        jobs.append((make_job(rng, cells, n, "data", ifo=1, start=INDEX_SPAN + 200), None))
    return jobs


def case_reseed(rng, cells):
    """an entry dropped and seeded with another identity while one of its windows leaves the FFT;
    that window keeps the pilots of the identity it was made for, and the next window of the entry
    takes the new one"""
    jobs = []
    identity = list(cells)
    plan = ((2048, "track", 4, False, 0), (1024, "track", 0, False, -10), (2048, "data", 0, False, 3),
            (1536, "track", 3, True, 1), (128, "data", 4, False, -2))
    for n, kind, symbol, extended, ifo in plan:
        entry = int(rng.integers(0, NUM_CELLS))
        new = int(rng.integers(0, 504))
        while new % 6 == identity[entry] % 6:
            new = int(rng.integers(0, 504))
        identity[entry] = new
        for reseed in ((new, int(rng.integers(1, n // 2 - 1))), None):
            job = make_job(rng, cells, n, kind, ifo=ifo, symbol=symbol, extended=extended, entry=entry)
            job["reseed"] = reseed
            jobs.append((job, None))
    return jobs


CASES = {"shift": case_shift, "half": case_half, "pilots": case_pilots, "inverse": case_inverse,
         "mixed": case_mixed, "wrap": case_wrap, "reseed": case_reseed}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, help="prefix; writes PREFIX.in and PREFIX.exp")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    cells = [int(x) for x in rng.integers(0, 504, NUM_CELLS)]
    jobs = CASES[args.case](rng, cells)
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    with open(str(out) + ".in", "w") as stimulus, open(str(out) + ".exp", "w") as expect:
        for index, cell_id in enumerate(cells):
            stimulus.write(f"3 {index} {cell_id}\n")
        for job, mantissa in jobs:
            n = job["size"]
            if mantissa is None:
                mantissa = random_bins(rng, n)
            kind_code = JOB[job["type"]]
            reseed = job.get("reseed")
            if reseed is not None:
                stimulus.write(f"4 {job['entry']} {reseed[0]} {reseed[1]}\n")
            stimulus.write(f"1 {kind_code} {SIZES[n]} {int(job['inverse'])} {job['ifo']} "
                           f"{job['start'] % INDEX_SPAN} {job['ramp']} {job['symbol']} {int(job['extended'])} "
                           f"{job['entry'] // 8} {job['entry'] % 8} {job['exponent']} {job['gap']} "
                           f"{job['reset']} {(job['start'] // INDEX_SPAN) % 3}\n")
            for j in range(n // 2):
                b0, b1 = mantissa[2 * j], mantissa[2 * j + 1]
                stimulus.write(f"2 {int(b0.real)} {int(b0.imag)} {int(b1.real)} {int(b1.imag)}\n")
            elements = expected_elements(job, mantissa, cells[job["entry"]])
            if reseed is not None:
                cells[job["entry"]] = reseed[0]
            skip = int(job["reset"] >= 0)
            exponent = job["exponent"] + (0 if job["inverse"] else 1)
            expect.write(f"1 {skip} {len(elements)} {kind_code} {job['entry'] % 8} {exponent} "
                         f"{int(job['inverse'])} {SIZES[n]}\n")
            for lane, kind, port, k, re, im in elements:
                expect.write(f"2 {lane} {kind} {port} {k} {int(round(re * 256))} {int(round(im * 256))}\n")
        stimulus.write("0\n")
        expect.write("0\n")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3

import argparse
import math
import subprocess
import sys
from concurrent.futures import ProcessPoolExecutor, ThreadPoolExecutor
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "capture"))
sys.path.insert(0, str(HERE.parent / "replica"))
sys.path.insert(0, str(HERE.parent / "fft"))

import capture_model  # noqa: E402
import check_replica  # noqa: E402
import fft_ref  # noqa: E402

# SCENARIO
POINTS = 16384
CODE_CHIPS = 1023
SAMPLES_PER_CHIP = 4
DWELL = CODE_CHIPS * SAMPLES_PER_CHIP  # one code period
SAMPLE_RATE = 16.368e6
CODE_RATE = 1 << 30  # a quarter chip per sample
TMBOC_MASK = (1 << 0) | (1 << 4) | (1 << 6) | (1 << 29)
CN0_DBHZ = 52.0
NOISE_LEVEL = 5.0  # rms of I and Q ahead of the 4-bit quantizer, in level units
CAP_SHIFT = 1
BIN_FIRST = -4
BIN_COUNT = 9
TRUE_BINS = (-2, 2)
BIN_OFFSET = 0.25  # largest Doppler offset from the true bin centre, in bins
WINDOW = 8
CAPTURES = 50
REQUIRED = 48
TOLERANCE_DB = 0.5
STRONG_DBHZ = (50.0, 52.0, 54.0, 56.0, 58.0, 60.0, 62.0, 64.0, 66.0, 68.0)  # one capture each
STRONG_SEED = 100

# E1C JOBS: two periods, the replica over the first, lags below N/2
E1C = 3
E1C_DWELL = 2 * DWELL
E1C_CN0_DBHZ = 56.0
E1C_BIN_FIRST = -1
E1C_BIN_COUNT = 3
E1C_TRUE_BINS = (-1, 1)
E1C_SEED = 200
E1C_SECONDARY = "0101111010100011000110110"
CBOC_A = math.sqrt(10 / 11)
CBOC_B = math.sqrt(1 / 11)


def grid_step(points, dwell):
    return ((points << 32) + dwell - 1) // dwell


def quantize(values):
    """Odd levels of a 4-bit offset-binary converter, -15..+15."""
    return np.clip(2 * np.floor(values / 2) + 1, -15, 15).astype(np.int64)


def make_capture(seed, cn0_dbhz=CN0_DBHZ, cap_shift=CAP_SHIFT):
    """One seeded capture: point words of the capture and the replica, and the truth."""
    rng = np.random.default_rng(1000 + seed)
    step = grid_step(POINTS, DWELL)

    # Code and replica
    words = [int(w) for w in rng.integers(0, 1 << 32, size=(CODE_CHIPS + 31) // 32, dtype=np.uint64)]
    code_bits = np.array([(words[c // 32] >> (c % 32)) & 1 for c in range(CODE_CHIPS)])
    chips = check_replica.replica_values(check_replica.PILOT, CODE_RATE, DWELL, CODE_CHIPS, code_bits, TMBOC_MASK,
                                         0, 0, 0, 0)
    replica_points = check_replica.grid(chips, POINTS, step)
    replica_words = [check_replica.word(v, fft_ref.replica_scale(DWELL, POINTS)) for v in replica_points]

    # Received signal at a random code phase and Doppler
    code_phase = int(rng.integers(0, DWELL))
    true_bin = int(rng.integers(TRUE_BINS[0], TRUE_BINS[1] + 1))
    offset = float(rng.uniform(-BIN_OFFSET, BIN_OFFSET))
    centre = float(rng.uniform(0.2, 0.3))
    carr_word = int(round(centre * 2**32)) & 0xFFFFFFFF
    frequency = carr_word / 2**32 + (true_bin + offset) / DWELL
    n = np.arange(DWELL)
    amplitude = NOISE_LEVEL * math.sqrt(2 * 10 ** (cn0_dbhz / 10) / SAMPLE_RATE)
    carrier_phase = float(rng.uniform(0, 2 * math.pi))
    signal = amplitude * np.roll(chips, -code_phase) * np.exp(1j * (2 * math.pi * frequency * n + carrier_phase))
    noise = rng.normal(0, NOISE_LEVEL, DWELL) + 1j * rng.normal(0, NOISE_LEVEL, DWELL)
    received = signal + noise
    samples = list(zip(quantize(received.real).tolist(), quantize(received.imag).tolist()))
    capture_words = capture_model.capture(samples, POINTS, DWELL, step, carr_word, cap_shift)

    truth = dict(code_phase=code_phase, code_point=-(-code_phase * step // 2**32), bin=true_bin, offset=offset)
    return capture_words, replica_words, truth


def e1c_replica_values(code_bits, dwell):
    """E1C chip times BOC(1,1) over the first period of the dwell, zero over the second."""
    phase = np.arange(dwell, dtype=np.uint64) * np.uint64(CODE_RATE)
    frac = (phase & np.uint64(0xFFFFFFFF)).astype(np.int64)
    chip = (phase >> np.uint64(32)).astype(np.int64)
    values = (1 - 2 * code_bits[chip % CODE_CHIPS]) * np.where(frac < (1 << 31), 1, -1)
    return np.where(chip < CODE_CHIPS, values, 0)


def make_e1c_capture(seed, cn0_dbhz=E1C_CN0_DBHZ, cap_shift=CAP_SHIFT):
    """One seeded E1 capture with the exact CBOC weights, E1B symbols and the E1C secondary code."""
    rng = np.random.default_rng(3000 + seed)
    step = grid_step(POINTS, E1C_DWELL)
    pilot = rng.integers(0, 2, CODE_CHIPS)
    data = rng.integers(0, 2, CODE_CHIPS)
    replica_points = check_replica.grid(e1c_replica_values(pilot, E1C_DWELL), POINTS, step)
    replica_words = [check_replica.word(v, fft_ref.replica_scale(E1C_DWELL, POINTS)) for v in replica_points]

    # Received signal, the pilot term subtracted
    code_phase = int(rng.integers(0, DWELL))
    true_bin = int(rng.integers(E1C_TRUE_BINS[0], E1C_TRUE_BINS[1] + 1))
    offset = float(rng.uniform(-BIN_OFFSET, BIN_OFFSET))
    centre = float(rng.uniform(0.2, 0.3))
    carr_word = int(round(centre * 2**32)) & 0xFFFFFFFF
    frequency = carr_word / 2**32 + (true_bin + offset) / E1C_DWELL
    n = np.arange(E1C_DWELL)
    position = code_phase + n
    chip = position // SAMPLES_PER_CHIP
    frac = (position % SAMPLES_PER_CHIP) / SAMPLES_PER_CHIP
    epoch = chip // CODE_CHIPS + int(rng.integers(0, len(E1C_SECONDARY)))
    index = chip % CODE_CHIPS
    secondary = np.array([1 - 2 * int(b) for b in E1C_SECONDARY])[epoch % len(E1C_SECONDARY)]
    symbols = 1 - 2 * rng.integers(0, 2, epoch.max() + 1)
    sc_a = np.where(frac < 0.5, 1.0, -1.0)
    sc_b = np.where(np.floor(frac * 12) % 2 == 0, 1.0, -1.0)
    e_b = (1 - 2 * data[index]) * symbols[epoch]
    e_c = (1 - 2 * pilot[index]) * secondary
    baseband = (e_b * (CBOC_A * sc_a + CBOC_B * sc_b) - e_c * (CBOC_A * sc_a - CBOC_B * sc_b)) / math.sqrt(2)
    amplitude = NOISE_LEVEL * math.sqrt(2 * 10 ** (cn0_dbhz / 10) / SAMPLE_RATE)
    carrier_phase = float(rng.uniform(0, 2 * math.pi))
    signal = amplitude * baseband * np.exp(1j * (2 * math.pi * frequency * n + carrier_phase))
    noise = rng.normal(0, NOISE_LEVEL, E1C_DWELL) + 1j * rng.normal(0, NOISE_LEVEL, E1C_DWELL)
    received = signal + noise
    samples = list(zip(quantize(received.real).tolist(), quantize(received.imag).tolist()))
    capture_words = capture_model.capture(samples, POINTS, E1C_DWELL, step, carr_word, cap_shift)

    # The peak lies at the lag where a whole period of the capture starts.
    start = (-code_phase) % DWELL
    lag = -(-start * step // 2**32)
    truth = dict(code_phase=code_phase, code_point=(POINTS - lag) % POINTS, bin=true_bin, offset=offset)
    return capture_words, replica_words, truth


def complex_words(words):
    values = np.array(words, dtype=np.int64)
    i_part = ((values >> 8) & 0xFF).astype(np.int64)
    q_part = (values & 0xFF).astype(np.int64)
    i_part -= np.where(i_part >= 128, 256, 0)
    q_part -= np.where(q_part >= 128, 256, 0)
    return i_part + 1j * q_part


def reference(capture_words, replica_words, bin_first=BIN_FIRST, bin_count=BIN_COUNT, span=POINTS):
    """Double-precision correlation of every bin, with the engine's bin rotation and lag order. Only the
    lags below `span` are searched."""
    x = np.fft.fft(complex_words(capture_words))
    r = np.fft.fft(complex_words(replica_words))
    k = np.arange(POINTS)
    power = np.empty((bin_count, span))
    for index in range(bin_count):
        m = bin_first + index
        power[index] = (np.abs(np.fft.fft(np.conj(x[(k + m) % POINTS]) * r)) ** 2)[:span]
    index, lag = np.unravel_index(int(np.argmax(power)), power.shape)
    floor = float(np.mean(power))
    neighbour = max(power[index, (lag - 1) % span], power[index, (lag + 1) % span])
    return dict(code_point=(POINTS - int(lag)) % POINTS, bin=bin_first + int(index),
                ratio=float(power[index, lag]) / floor, margin=to_db(float(power[index, lag] / neighbour)))


def specified(capture_words, replica_words, bin_first=BIN_FIRST, bin_count=BIN_COUNT, span=POINTS):
    """Peak and floor of the specified arithmetic, from the bit-exact model of the FFT unit test."""
    bins = list(range(bin_first, bin_first + bin_count))
    saturated = [0]
    words = fft_ref.model_bins(complex_words(capture_words), complex_words(replica_words), bins, saturated)
    reference_exponent = 2 * words[bins[0]][0]
    floor_sum = 0
    best = None
    for m in bins:
        exponent, by_lag = words[m]
        power = (np.real(by_lag).astype(np.int64) ** 2 + np.imag(by_lag).astype(np.int64) ** 2)[:span]
        total = int(power.sum())
        if 2 * exponent >= reference_exponent:
            total <<= 2 * exponent - reference_exponent
        else:
            total >>= reference_exponent - 2 * exponent
        floor_sum = min(floor_sum + total, (1 << 64) - 1)
        lag = int(np.argmax(power))
        value = int(power[lag]) << (2 * exponent)
        if best is None or value > best[0]:
            best = (value, m, (POINTS - lag) % POINTS)
    return dict(value=best[0], bin=best[1], code_point=best[2], floor_sum=floor_sum,
                floor_exponent=reference_exponent, saturated=min(saturated[0], (1 << 32) - 1))


def evaluate(case):
    search = case.get("search", {})
    return (reference(case["capture"], case["replica"], **search),
            specified(case["capture"], case["replica"], **search))


def sample_of_point(point, dwell=DWELL):
    return (point << 32) // grid_step(POINTS, dwell)


def to_db(ratio):
    return 10 * math.log10(ratio) if ratio > 0 else -math.inf


def write_words(path, words):
    path.write_text("".join(f"{w:04x}\n" for w in words))


def parse_results(path):
    results = {}
    if not path.exists():
        return results
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0] != "result":
            continue
        values = [int(v) for v in fields[1:]]
        results[values[0]] = dict(aborted=values[1], count=values[2], floor_sum=values[3], floor_exponent=values[4],
                                  code_point=values[5], bin=values[6], exponent=values[7], power=values[8],
                                  cycles=values[13], saturated=values[14])
    return results


def block_ratio(result, points=POINTS, bin_count=BIN_COUNT):
    """P_peak 2^e_peak over Fsum 2^e_ref / (N B), with power exponents."""
    if result["floor_sum"] == 0:
        return math.inf
    peak = result["power"] * 2.0 ** result["exponent"]
    floor = result["floor_sum"] * 2.0 ** result["floor_exponent"] / (points * bin_count)
    return peak / floor


def compare(case, ref, model, got):
    """One line of the table and the verdict of one capture."""
    truth = case["truth"]
    ref_db = to_db(ref["ratio"])
    if got is None or got["aborted"] or got["count"] == 0:
        return f"{case['seed']:4d} {case['cn0']:5.1f}  no usable result from the block", None
    conforming = (got["power"] << got["exponent"]) == model["value"] and got["bin"] == model["bin"] and \
        got["code_point"] == model["code_point"] and got["floor_sum"] == model["floor_sum"] and \
        got["floor_exponent"] == model["floor_exponent"] and got["saturated"] == model["saturated"]
    search = case.get("search", {})
    dwell = case.get("dwell", DWELL)
    got_db = to_db(block_ratio(got, search.get("span", POINTS), search.get("bin_count", BIN_COUNT)))
    difference = got_db - ref_db
    same_sample = got["bin"] == ref["bin"] and \
        sample_of_point(got["code_point"], dwell) == sample_of_point(ref["code_point"], dwell)
    within = abs(difference) <= TOLERANCE_DB
    ok = same_sample and within
    notes = [] if ok else (["position"] if not same_sample else []) + (["ratio"] if not within else [])
    line = (f"{case['seed']:4d} {case['cn0']:5.1f}  {truth['code_point']:8d} {truth['bin']:3d} {truth['offset']:+.2f} | "
            f"{ref['code_point']:8d} {ref['bin']:3d} {ref_db:6.2f} | "
            f"{got['code_point']:8d} {got['bin']:3d} {got_db:6.2f} {got['saturated']:6d} | {difference:+6.2f}  "
            f"{'ok' if ok else 'MISS ' + ','.join(notes)}")
    return line, dict(ok=ok, difference=difference, conforming=conforming, same_point=got["code_point"] ==
                      ref["code_point"] and got["bin"] == ref["bin"], saturated=got["saturated"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--shards", type=int, default=8)
    parser.add_argument("--captures", type=int, default=CAPTURES)
    parser.add_argument("--e1c", action="store_true", help="E1C jobs in place of the L1C pilot set")
    args = parser.parse_args()
    work = Path(args.dir)
    work.mkdir(parents=True, exist_ok=True)

    # CAPTURES, THE TARGET SET THEN ONE STRONG SIGNAL PER LEVEL
    if args.e1c:
        seeds = [E1C_SEED + k for k in range(args.captures)]
        levels = [E1C_CN0_DBHZ] * args.captures
        strong_levels = []
        maker = make_e1c_capture
        search = dict(bin_first=E1C_BIN_FIRST, bin_count=E1C_BIN_COUNT, span=POINTS // 2)
        dwell = E1C_DWELL
        signal = f" {E1C}"
    else:
        seeds = list(range(args.captures)) + [STRONG_SEED + k for k in range(len(STRONG_DBHZ))]
        levels = [CN0_DBHZ] * args.captures + list(STRONG_DBHZ)
        strong_levels = list(STRONG_DBHZ)
        maker = make_capture
        search = dict(bin_first=BIN_FIRST, bin_count=BIN_COUNT, span=POINTS)
        dwell = DWELL
        signal = ""
    cases = []
    with ProcessPoolExecutor(max_workers=args.shards) as pool:
        made = list(pool.map(maker, seeds, levels))
    for seed, cn0, (capture_words, replica_words, truth) in zip(seeds, levels, made):
        capture_file = work / f"capture_{seed}.hex"
        replica_file = work / f"replica_{seed}.hex"
        write_words(capture_file, capture_words)
        write_words(replica_file, replica_words)
        cases.append(dict(seed=seed, cn0=cn0, capture=capture_words, replica=replica_words, truth=truth,
                          capture_file=capture_file, replica_file=replica_file, search=search, dwell=dwell))

    # SIMULATION, SEEDS SPREAD OVER SHARDS
    shards = max(1, min(args.shards, len(cases)))
    runs = []
    for shard in range(shards):
        plan = work / f"plan_{shard}.txt"
        log = work / f"results_{shard}.txt"
        lines = [f"{c['seed']} {search['bin_first']} {search['bin_count']} {WINDOW} {c['capture_file']} "
                 f"{c['replica_file']}{signal}" for c in cases[shard::shards]]
        plan.write_text("\n".join(lines) + "\n")
        if log.exists():
            log.unlink()
        runs.append((plan, log, work / f"sim_{shard}.log"))

    def simulate(run):
        plan, log, sim_log = run
        with open(sim_log, "w") as out:
            status = subprocess.run([args.sim, "--points", str(POINTS), "--plan", str(plan), "--log", str(log)],
                                    stdout=out, stderr=subprocess.STDOUT, timeout=1200)
        return status.returncode

    with ThreadPoolExecutor(max_workers=shards) as pool:
        statuses = list(pool.map(simulate, runs))
    results = {}
    for (plan, log, sim_log), status in zip(runs, statuses):
        if status != 0:
            print(f"simulation of {plan.name} exited {status}, see {sim_log}")
        results.update(parse_results(log))

    # COMPARISON
    with ProcessPoolExecutor(max_workers=args.shards) as pool:
        expected = list(pool.map(evaluate, cases))
    level = levels[0] if levels else CN0_DBHZ
    if args.e1c:
        print(f"E1C jobs, {POINTS} points, dwell {dwell} samples with the replica over the first {DWELL}, lags below "
              f"{search['span']}, {search['bin_count']} bins from {search['bin_first']}, cap_shift {CAP_SHIFT}, "
              f"{args.captures} captures at {level:.1f} dB-Hz")
    else:
        print(f"{POINTS} points, dwell {DWELL} samples, {BIN_COUNT} bins from {BIN_FIRST}, cap_shift {CAP_SHIFT}, "
              f"{args.captures} captures at {CN0_DBHZ:.1f} dB-Hz and one at each of "
              f"{', '.join(f'{v:.0f}' for v in STRONG_DBHZ)} dB-Hz")
    print("seed  dBHz     truth pt bin  offs |  numpy pt bin   dB  |  block pt bin   dB     sat | diff dB  result")
    verdicts = []
    for case, (ref, model) in zip(cases, expected):
        line, verdict = compare(case, ref, model, results.get(case["seed"]))
        print(line)
        verdicts.append(verdict)

    target = [v for v in verdicts[:args.captures] if v is not None]
    strong = [v for v in verdicts[args.captures:] if v is not None]
    good = sum(v["ok"] for v in target)
    if target:
        spread = np.array([v["difference"] for v in target])
        print(f"ratio difference block - numpy at {level:.1f} dB-Hz: mean {spread.mean():+.2f} dB, "
              f"mean magnitude {np.abs(spread).mean():.2f} dB, min {spread.min():+.2f} dB, max {spread.max():+.2f} dB")
    conforming = sum(v["conforming"] for v in target + strong)
    close = sum(ref["margin"] < TOLERANCE_DB for ref, _ in expected[:args.captures])
    print(f"peak, floor and saturation count equal to the specified arithmetic: {conforming} of {len(cases)}")
    print(f"reference peaks with a neighbouring lag within {TOLERANCE_DB} dB: {close} of {args.captures}")
    print(f"same code point and bin: {sum(v['same_point'] for v in target)} of {args.captures}")
    if strong_levels:
        print(f"strong signals within {TOLERANCE_DB} dB at the same code-phase sample and bin: "
              f"{sum(v['ok'] for v in strong)} of {len(strong_levels)}, saturated components "
              f"{', '.join(str(v['saturated']) for v in strong)}")
    print(f"within {TOLERANCE_DB} dB at the same code-phase sample and bin: {good} of {args.captures}, "
          f"target {REQUIRED} of {CAPTURES}")
    passed = good >= REQUIRED and args.captures == CAPTURES and len(strong) == len(strong_levels) and \
        all(v["ok"] for v in strong) and conforming == len(cases)
    print(f"{int(passed)} passed, {int(not passed)} failed")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())

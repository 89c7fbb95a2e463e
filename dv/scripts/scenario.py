#!/usr/bin/env python3
import argparse
import json
import os

import numpy as np
from scipy import signal as sps

SAMPLE_RATE = 16.368e6
CARRIER_HZ = {"L1": 1575.42e6, "L2": 1227.60e6}
TMBOC_MASK = 0x20000051
E1_SECONDARY = "0101111010100011000110110"
CBOC_A = np.sqrt(10.0 / 11.0)
CBOC_B = np.sqrt(1.0 / 11.0)
SIGNAL_CODES = {"L1C": 0, "L2C": 1, "E1": 2}
FLAG_VALID = 1
FLAG_STOPPED = 2


# CODES
def random_bits(rng, count):
    return rng.integers(0, 2, count, dtype=np.uint8)


def lfsr_bits(taps, init, length, count):
    state = init
    bits = np.zeros(count, dtype=np.uint8)
    steps = 0
    for k in range(count):
        bits[k] = state & 1
        state = (state >> 1) ^ (taps if state & 1 else 0)
        steps += 1
        if length and steps == length:
            state = init
            steps = 0
    return bits


# Random taps can give a short or lopsided sequence, so draw until it is balanced.
def balanced_lfsr(rng, chips, length):
    while True:
        taps = int(rng.integers(1, 1 << 26)) | (1 << 26)
        init = int(rng.integers(1, 1 << 27))
        bits = lfsr_bits(taps, init, length, chips)
        if abs(bits.mean() - 0.5) < 0.05:
            return taps, init, bits


def signs(bits):
    return 1.0 - 2.0 * bits.astype(np.float64)


# SUBCARRIERS
def boc11(frac):
    return np.where(frac < 0.5, 1.0, -1.0)


def boc61(frac):
    return np.where(np.floor(frac * 12) % 2 == 0, 1.0, -1.0)


# CHANNEL IMPAIRMENTS
# The scattered part is drawn at a low rate and interpolated, because a filter whose corner
# sits a million times below the sample rate is not stable in direct form.
FADING_RATE = 2000.0


def rayleigh_gain(rng, count, spread_hz, rician_k=0.0):
    if spread_hz <= 0:
        return np.ones(count, dtype=complex)
    slow_count = int(np.ceil(count * FADING_RATE / SAMPLE_RATE)) + 64
    white = rng.normal(size=slow_count) + 1j * rng.normal(size=slow_count)
    sections = sps.butter(2, spread_hz / (FADING_RATE / 2), output="sos")
    faded = sps.sosfilt(sections, white)[32:]
    faded /= np.sqrt(np.mean(np.abs(faded) ** 2))
    slow_time = np.arange(len(faded)) / FADING_RATE
    time = np.arange(count) / SAMPLE_RATE
    scattered = np.interp(time, slow_time, faded.real) + 1j * np.interp(time, slow_time, faded.imag)
    return (np.sqrt(rician_k) + scattered) / np.sqrt(rician_k + 1.0)


def quantize(values, width, fmt):
    top = (1 << width) - 1
    level = np.clip(2 * np.floor(values / 2) + 1, -top, top).astype(np.int64)
    if fmt == "offset":
        return ((level + top) // 2).astype(np.uint8)
    sign = (level < 0).astype(np.uint8) << (width - 1)
    return (sign | ((np.abs(level) - 1) // 2)).astype(np.uint8)


# SIGNALS
def code_phase(scenario, count):
    band = scenario["band"]
    chips_per_sample = scenario.get("chips_per_sample", 0.25)
    code_doppler = 1.0 + scenario.get("doppler_hz", 0.0) / CARRIER_HZ[band]
    rate = chips_per_sample * code_doppler
    phase = scenario.get("code_phase_chips", 0.0) + rate * np.arange(count)
    drift = scenario.get("doppler_rate_hz_s", 0.0)
    if drift:
        seconds = np.arange(count) / SAMPLE_RATE
        phase += chips_per_sample * SAMPLE_RATE / CARRIER_HZ[band] * 0.5 * drift * seconds**2
    return phase, rate


def l1c_signal(scenario, codes, count):
    chips = scenario["code_chips"]
    phase, rate = code_phase(scenario, count)
    chip = np.floor(phase).astype(np.int64)
    frac = phase - chip
    epoch = chip // chips
    index = chip % chips
    tmboc = ((TMBOC_MASK >> (index % 33)) & 1).astype(bool)
    subcarrier = np.where(tmboc, boc61(frac), boc11(frac))
    secondary = signs(codes["secondary"])[epoch % len(codes["secondary"])]
    data_bits = signs(codes["data_bits"])[epoch % len(codes["data_bits"])]
    pilot = signs(codes["pilot"])[index] * subcarrier * secondary
    data = signs(codes["data"])[index] * boc11(frac) * data_bits
    return np.sqrt(0.75) * pilot + np.sqrt(0.25) * data, rate, epoch, index, frac


# The pilot term is subtracted, as in the E1 signal definition.
def e1_signal(scenario, codes, count):
    chips = scenario["code_chips"]
    phase, rate = code_phase(scenario, count)
    chip = np.floor(phase).astype(np.int64)
    frac = phase - chip
    epoch = chip // chips
    index = chip % chips
    secondary = signs(codes["secondary"])[epoch % len(codes["secondary"])]
    symbols = signs(codes["data_bits"])[epoch % len(codes["data_bits"])]
    e_b = signs(codes["data"])[index] * symbols
    e_c = signs(codes["pilot"])[index] * secondary
    sc_a = boc11(frac)
    sc_b = boc61(frac)
    value = (e_b * (CBOC_A * sc_a + CBOC_B * sc_b) - e_c * (CBOC_A * sc_a - CBOC_B * sc_b)) / np.sqrt(2.0)
    return value, rate, epoch, index, frac


def l2c_signal(scenario, codes, count):
    chips = scenario["code_chips"]
    phase, rate = code_phase(scenario, count)
    composite_phase = 2 * phase
    composite = np.floor(composite_phase).astype(np.int64)
    epoch = composite // (2 * chips)
    index = composite % (2 * chips)
    data_bits = signs(codes["data_bits"])[epoch % len(codes["data_bits"])]
    cm = signs(codes["cm"])[index // 2] * data_bits
    cl_start = scenario.get("cl_period", 0) * chips
    cl_index = (cl_start + epoch * chips + index // 2) % len(codes["cl"])
    cl = signs(codes["cl"])[cl_index]
    value = np.where(index % 2 == 0, cm, cl)
    return value, 2 * rate, epoch, index, composite_phase - composite


# A second L1C satellite whose pilot shares a chosen fraction of its chips with the tracked
# one, so that its prompt correlation leaks into the tracked channel.
def cross_signal(scenario, codes, count, sigma):
    cross = scenario["cross"]
    rng = np.random.default_rng(cross.get("seed", 99))
    chips = scenario["code_chips"]
    own = {
        "pilot": np.where(rng.random(chips) < cross.get("shared", 0.0), codes["pilot"], random_bits(rng, chips)),
        "data": random_bits(rng, chips),
        "secondary": random_bits(rng, len(codes["secondary"])),
        "data_bits": random_bits(rng, len(codes["data_bits"])),
    }
    other = dict(scenario)
    other["doppler_hz"] = cross.get("doppler_hz", 0.0)
    other["code_phase_chips"] = cross.get("code_phase_chips", 0.0)
    other.pop("doppler_rate_hz_s", None)
    baseband = l1c_signal(other, own, count)[0]
    doppler = (scenario.get("if_hz", 0.0) + other["doppler_hz"]) / SAMPLE_RATE
    amplitude = np.sqrt(10.0 ** (cross["cn0_dbhz"] / 10.0) * 2 * sigma**2 / SAMPLE_RATE)
    interferer = amplitude * baseband * np.exp(2j * np.pi * (cross.get("carrier_phase_cycles", 0.0) + doppler * np.arange(count)))
    interferer[: cross.get("starts_at", 0)] = 0.0
    return interferer


def make_codes(scenario, rng):
    chips = scenario["code_chips"]
    codes = {"data_bits": random_bits(rng, 64)}
    if scenario["signal"] == "L1C":
        codes["pilot"] = random_bits(rng, chips)
        codes["data"] = random_bits(rng, chips)
        codes["secondary"] = random_bits(rng, scenario.get("sec_len", 64))
        return codes, {}
    if scenario["signal"] == "E1":
        codes["pilot"] = random_bits(rng, chips)
        codes["data"] = random_bits(rng, chips)
        codes["secondary"] = np.array([int(b) for b in E1_SECONDARY], dtype=np.uint8)
        return codes, {}
    cl_len = scenario.get("cl_len", 75 * chips)
    cm_taps, cm_init, cm = balanced_lfsr(rng, chips, chips)
    cl_taps, cl_init, cl = balanced_lfsr(rng, cl_len, cl_len)
    codes["cm"] = cm
    codes["cl"] = cl
    return codes, {"cm_taps": cm_taps, "cm_init": cm_init, "cl_taps": cl_taps, "cl_init": cl_init, "cl_len": cl_len}


# Per-seed draws of scenario values, each uniform over its range or picked from its list.
def draw_values(scenario, seed):
    rng = np.random.default_rng(seed + 1000)
    drawn = dict(scenario)
    for name, spread in scenario.get("draws", {}).items():
        if isinstance(spread, dict):
            drawn[name] = float(rng.choice(spread["choice"]))
        else:
            drawn[name] = float(rng.uniform(spread[0], spread[1]))
    return drawn


BUILDERS = {"L1C": l1c_signal, "L2C": l2c_signal, "E1": e1_signal}


# One satellite's carrier-modulated signal before noise, its codes and its truth.
def satellite(scenario, rng, seed, sigma):
    count = scenario["samples"]
    codes, lfsr = make_codes(scenario, np.random.default_rng(scenario.get("code_seed", seed)))
    baseband, rate, epoch, index, frac = BUILDERS[scenario["signal"]](scenario, codes, count)

    # CARRIER, FADING AND BLOCKAGE
    doppler = (scenario.get("if_hz", 0.0) + scenario.get("doppler_hz", 0.0)) / SAMPLE_RATE
    carrier_phase = scenario.get("carrier_phase_cycles", 0.0) + doppler * np.arange(count)
    if scenario.get("doppler_rate_hz_s", 0.0):
        carrier_phase += 0.5 * scenario["doppler_rate_hz_s"] * (np.arange(count) / SAMPLE_RATE) ** 2
    gain = rayleigh_gain(rng, count, scenario.get("fading_hz", 0.0), scenario.get("fading_k", 0.0))
    for start, stop in scenario.get("blockages", []):
        gain[start:stop] = 0.0
    if "sets_at" in scenario:
        gain[scenario["sets_at"]:] = 0.0

    # LEVEL AT THE GIVEN C/N0
    cn0 = 10.0 ** (scenario.get("cn0_dbhz", 50.0) / 10.0)
    amplitude = np.sqrt(cn0 * 2 * sigma**2 / SAMPLE_RATE)
    wave = amplitude * gain * baseband * np.exp(2j * np.pi * carrier_phase)

    truth = {
        "seed": seed,
        "samples": count,
        "code_rate": rate,
        "chip_at_sample0": float(index[0] + frac[0]),
        "epoch_at_sample0": int(epoch[0]),
        "doppler_cycles_per_sample": doppler,
        "amplitude": float(amplitude),
        "noise_sigma": sigma,
        "cn0_dbhz": scenario.get("cn0_dbhz", 50.0),
    }
    truth.update(lfsr)
    if "doppler_rate_hz_s" in scenario:
        truth["doppler_rate_hz_s"] = scenario["doppler_rate_hz_s"]
        truth["chips_per_sample"] = scenario.get("chips_per_sample", 0.25)
    for name in ("sets_at", "start_offset_chips", *scenario.get("draws", {})):
        if name in scenario:
            truth[name] = scenario[name]
    for number, (start, stop) in enumerate(scenario.get("blockages", [])):
        if scenario.get("blockage_truth", False):
            truth[f"blockage{number}_start"] = start
            truth[f"blockage{number}_stop"] = stop
    if "cl_period" in scenario:
        truth["cl_count_at_sample0"] = int((scenario["cl_period"] * scenario["code_chips"] + epoch[0] * scenario["code_chips"] + index[0] // 2) % lfsr["cl_len"])
    return wave, codes, truth


# QUANTIZER AND FRONT-END FAULTS
def front_end(scenario, analog, gaps, stopped):
    width = scenario.get("width", 4)
    fmt = scenario.get("format", "offset")
    codes_i = quantize(analog.real, width, fmt)
    codes_q = quantize(analog.imag, width, fmt)
    flags = np.full(len(analog), FLAG_VALID, dtype=np.uint8)
    for start, stop in gaps:
        flags[start:stop] = 0
    for start, stop in stopped:
        flags[start:stop] |= FLAG_STOPPED
    return np.stack([codes_i | (codes_q << 4), flags], axis=1).astype(np.uint8)


def generate(scenario, seed):
    if "draws" in scenario:
        scenario = draw_values(scenario, seed)
    rng = np.random.default_rng(seed)
    count = scenario["samples"]
    sigma = scenario.get("noise_sigma", 5.0)
    wave, codes, truth = satellite(scenario, rng, seed, sigma)

    # NOISE
    noise = sigma * (rng.normal(size=count) + 1j * rng.normal(size=count))
    analog = wave + noise
    if "cross" in scenario:
        analog += cross_signal(scenario, codes, count, sigma)
    packed = front_end(scenario, analog, scenario.get("gaps", []), scenario.get("stopped", []))
    return packed, codes, truth


def bit_string(bits):
    return "".join("1" if b else "0" for b in bits)


# PAIRED BANDS
# One satellite on L1C and L2C. The CM chip rate is half the L1C chip rate, so a CM period
# spans two L1C epochs and starts with an even one. The L2 Doppler is the L1 Doppler times 60/77.
def pair_bands(scenario):
    shared = {k: scenario[k] for k in ("code_chips", "samples", "noise_sigma", "width", "format") if k in scenario}
    rate = scenario.get("chips_per_sample", 0.25)
    l1 = dict(shared, band="L1", signal="L1C", sec_len=scenario.get("sec_len", 64), chips_per_sample=rate)
    l1.update(code_seed=scenario.get("code_seed", 1), code_phase_chips=scenario["code_phase_chips"],
              doppler_hz=scenario["doppler_hz"], carrier_phase_cycles=scenario.get("l1_carrier_phase_cycles", 0.0),
              cn0_dbhz=scenario.get("l1_cn0_dbhz", 50.0), blockages=scenario.get("l1_blockages", []))
    l2 = dict(shared, band="L2", signal="L2C", chips_per_sample=rate / 2, cl_period=scenario.get("cl_period", 0))
    l2.update(code_seed=scenario.get("code_seed", 1) + 1, code_phase_chips=scenario["code_phase_chips"] / 2,
              doppler_hz=scenario["doppler_hz"] * 60.0 / 77.0,
              carrier_phase_cycles=scenario.get("l2_carrier_phase_cycles", 0.0),
              cn0_dbhz=scenario.get("l2_cn0_dbhz", 50.0), blockages=scenario.get("l2_blockages", []))
    return {"l1": l1, "l2": l2}


def write_truth(scenario, out, codes, truth):
    with open(os.path.join(out, "codes.txt"), "w") as handle:
        for name in ("pilot", "data", "secondary", "cm", "cl", "data_bits"):
            if name in codes:
                handle.write(f"{name} {bit_string(codes[name])}\n")
        for name in ("cm_taps", "cm_init", "cl_taps", "cl_init", "cl_len"):
            if name in truth:
                handle.write(f"{name} {truth[name]}\n")
    truth["width"] = scenario.get("width", 4)
    truth["format"] = 0 if scenario.get("format", "offset") == "offset" else 1
    truth["code_chips"] = scenario["code_chips"]
    truth["signal"] = SIGNAL_CODES[scenario["signal"]]
    truth["band"] = 0 if scenario["band"] == "L1" else 1
    with open(os.path.join(out, "truth.json"), "w") as handle:
        json.dump(truth, handle, indent=2)
    with open(os.path.join(out, "truth.txt"), "w") as handle:
        for name, value in truth.items():
            handle.write(f"{name} {float(value)!r}\n")


def write_case(scenario, out, seed):
    os.makedirs(out, exist_ok=True)
    packed, codes, truth = generate(scenario, seed)
    packed.tofile(os.path.join(out, "samples.bin"))
    write_truth(scenario, out, codes, truth)


# MIXED SCENES
# Satellites of any signal share the noise and front end of their band. Each band's stream goes
# to l1/ or l2/, and satellite k gets a folder satK with its codes, its truth and its band's samples.
def write_scene(scene, out, seed):
    shared = {k: v for k, v in scene.items() if k != "satellites"}
    members = []
    for number, entry in enumerate(scene["satellites"]):
        sat = dict(shared, code_seed=seed + 100 * (number + 1))
        sat.update(entry)
        sat.setdefault("band", "L2" if sat["signal"] == "L2C" else "L1")
        members.append(sat)
    count = scene["samples"]
    sigma = scene.get("noise_sigma", 5.0)
    for offset, band in enumerate(("L1", "L2")):
        on_band = [k for k, sat in enumerate(members) if sat["band"] == band]
        if not on_band:
            continue
        rng = np.random.default_rng(seed + offset)
        analog = np.zeros(count, dtype=complex)
        results = []
        for k in on_band:
            wave, codes, truth = satellite(members[k], rng, seed, sigma)
            analog += wave
            results.append((k, codes, truth))
        analog += sigma * (rng.normal(size=count) + 1j * rng.normal(size=count))
        name = band.lower()
        gaps = scene.get("gaps", []) + scene.get(f"{name}_gaps", [])
        stopped = scene.get("stopped", []) + scene.get(f"{name}_stopped", [])
        packed = front_end(scene, analog, gaps, stopped)
        os.makedirs(os.path.join(out, name), exist_ok=True)
        band_file = os.path.join(out, name, "samples.bin")
        packed.tofile(band_file)
        for k, codes, truth in results:
            folder = os.path.join(out, f"sat{k}")
            os.makedirs(folder, exist_ok=True)
            target = os.path.join(folder, "samples.bin")
            if os.path.exists(target):
                os.remove(target)
            os.link(band_file, target)
            write_truth(members[k], folder, codes, truth)


def main():
    parser = argparse.ArgumentParser(description="Write a sample stream and its truth for a scenario.")
    parser.add_argument("scenario", help="scenario JSON file")
    parser.add_argument("out", help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(args.scenario) as handle:
        scenario = json.load(handle)
    if "satellites" in scenario:
        write_scene(scenario, args.out, args.seed)
    elif scenario.get("signal") == "L1C+L2C":
        for offset, (name, band) in enumerate(pair_bands(scenario).items()):
            write_case(band, os.path.join(args.out, name), args.seed + offset)
    else:
        write_case(scenario, args.out, args.seed)


if __name__ == "__main__":
    main()

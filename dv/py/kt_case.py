#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import kt_channels  # noqa: E402
import kt_float  # noqa: E402
import kt_layout  # noqa: E402

RING_BASE = 0x00_0100_0000
DATA_BASE = 0x00_1000_0000
REGION_ALIGN = 4096
OUTPUT_FILL = 0xA5              # output regions start as a pattern that fails every check if left unwritten

LOADING_MARGIN = 2.0             # pivots within this factor of the loading threshold may go either way

JOB_DEFAULTS = {
    "antennas": 64,
    "layers": 8,
    "first_rb": 0,
    "rbs": 24,
    "modulation": "256qam",
    "waveform": "cp-ofdm",
    "channel": {"model": "rayleigh"},
    "snr_db": 20.0,
    "backoff_db": 12.0,
    "mode": "exact",
    "spacing": 1,
    "tau": 0.0,
    "terms": 1,
    "initializer": 0,
    "alpha": 1.0,
    "llr_scale": 1.0,
    "precoder": False,
}


# SPEC

def load_spec(path):
    with open(path) as handle:
        spec = json.load(handle)
    defaults = dict(JOB_DEFAULTS)
    defaults.update(spec.get("defaults", {}))
    jobs = []
    for entry in spec["jobs"]:
        job = dict(defaults)
        job.update(entry)
        unknown = set(job) - set(JOB_DEFAULTS) - {"regularization", "target_db", "check"}
        if unknown:
            raise ValueError(f"{path}: unknown job keys {sorted(unknown)}")
        jobs.append(job)
    spec["jobs"] = jobs
    return spec


def per_layer(value, layers):
    values = list(value) if isinstance(value, (list, tuple)) else [value] * layers
    if len(values) != layers:
        raise ValueError(f"expected {layers} per-layer entries, got {len(values)}")
    return [v.lower() for v in values]


# CHANNEL

def base_channel(rng, model, width, antennas, layers):
    kind = model["model"]
    if kind == "rayleigh":
        return kt_channels.rayleigh(rng, width, antennas, layers)
    if kind == "multipath":
        return kt_channels.multipath(rng, width, antennas, layers, model["delay_spread"])
    if kind == "conditioned":
        return kt_channels.ill_conditioned(rng, width, antennas, layers, model["condition"])
    raise ValueError(f"unknown channel model {kind}")


def make_channel(rng, model, width, antennas, layers):
    channel = base_channel(rng, model, width, antennas, layers)
    if "step_at" in model:
        other = base_channel(rng, model, width, antennas, layers)
        channel = kt_channels.channel_step(channel, other, model["step_at"])
    if "correlated" in model:
        channel = kt_channels.correlate(rng, channel, model["correlated"])
    if "fade_db" in model:
        channel = kt_channels.fade(channel, model["fade_from"], model["fade_db"])
    if "near_far_db" in model:
        channel = kt_channels.near_far(channel, model["near_far_db"])
    if "identical" in model:
        source, copy = model["identical"]
        channel = kt_channels.identical_users(channel, source, copy)
    if "zero_layer" in model:
        channel = kt_channels.zero_column(channel, model["zero_layer"],
                                          model.get("zero_first", 0), model.get("zero_last"))
    return channel


# MODES
# The descriptor carries tau in Q0.16 and alpha in Q2.14, so the float model takes the coded values.

def coded(value, fraction_bits):
    return kt_layout.unsigned_fixed(value, fraction_bits) / (1 << fraction_bits)


def mode_result(job, channel, samples, n0):
    """Float result of the job's mode. 'exceeds' marks the subcarriers whose unpromoted step
    exceeds the Lemma 4 bound tau (or whose series need not converge), 'base' the base points."""
    width = channel.shape[0]
    threshold = coded(job["tau"], 16)
    if job["mode"] == "adaptive":
        result = kt_float.adaptive(channel, samples, n0, job["spacing"], threshold)
        result["base"] = kt_float.base_points(width, job["spacing"]) == np.arange(width)
        result["exceeds"] = result["promoted"].copy()
    elif job["mode"] == "approximate":
        result = kt_float.approximate(channel, samples, n0, job["terms"], job["initializer"],
                                      coded(job["alpha"], 14), threshold)
        result["base"] = np.zeros(width, dtype=bool)
        result["exceeds"] = result["promoted"].copy()
    else:
        result = kt_float.mmse(channel, samples, n0)
        result["base"] = np.ones(width, dtype=bool)
        result["exceeds"] = np.zeros(width, dtype=bool)
        result["residual_norm2"] = np.zeros(width)
        result["x_step"] = result["x"]
    return result


# ONE JOB

def build_job(job, rng):
    width = job["rbs"] * kt_channels.SUBCARRIERS_PER_RB
    antennas, layers, symbols = job["antennas"], job["layers"], kt_layout.DATA_SYMBOLS
    modulations = per_layer(job["modulation"], layers)
    waveforms = per_layer(job["waveform"], layers)
    for waveform in waveforms:
        if waveform not in kt_layout.WAVEFORMS:
            raise ValueError(f"unknown waveform {waveform}")
    if "dft-s-ofdm" in waveforms and not kt_float.dfts_length_valid(width):
        raise ValueError(f"{width} subcarriers is not a DFT-s-OFDM length")

    channel = make_channel(rng, job["channel"], width, antennas, layers)
    data, bits = kt_channels.random_symbols(rng, width, symbols, modulations)
    transmitted = data.copy()
    for u, waveform in enumerate(waveforms):
        if waveform == "dft-s-ofdm":
            transmitted[:, :, u] = kt_float.transform_precode(data[:, :, u], axis=0)
    noise = kt_channels.noise_power(job["snr_db"])
    received = kt_channels.receive(rng, channel, transmitted, noise)
    channel_int, samples_int, scale = kt_channels.quantize(channel, received, job["backoff_db"])

    regularization = job.get("regularization", noise) * scale ** 2
    n0_mantissa, n0_exponent = kt_layout.encode_n0(regularization)
    n0 = kt_layout.decode_n0(n0_mantissa, n0_exponent)

    result = mode_result(job, channel_int, samples_int, n0)
    equalized = result["x"]
    gain = np.broadcast_to(result["mu"][:, None, :], equalized.shape).copy()
    rho = np.broadcast_to(result["rho"][:, None, :], equalized.shape).copy()
    detected = equalized.copy()
    for u, waveform in enumerate(waveforms):
        if waveform == "dft-s-ofdm":
            average, average_rho = kt_float.dfts_gain(result["mu"][:, u:u + 1])
            detected[:, :, u] = kt_float.transform_deprecode(equalized[:, :, u], axis=0)
            gain[:, :, u] = average[0]
            rho[:, :, u] = average_rho[0]
    llrs = [kt_float.llr_maxlog(detected[:, :, u].T, gain[:, :, u].T, rho[:, :, u].T, modulations[u])
            for u in range(layers)]

    clip_sample = kt_channels.clipped(samples_int).any(axis=2)
    clip_channel = kt_channels.clipped(channel_int).any(axis=(1, 2))
    must_load = result["failed"] | (result["pivot"] < kt_float.LOADING_PIVOT / LOADING_MARGIN)
    may_load = result["failed"] | (result["pivot"] < kt_float.LOADING_PIVOT * LOADING_MARGIN)
    excluded = (clip_sample[:, :, None] | clip_channel[:, None, None] | result["zero_column"][:, None, :]
                | may_load[:, None, None])

    return {
        "width": width,
        "modulations": modulations,
        "waveforms": waveforms,
        "channel_int": channel_int,
        "samples_int": samples_int,
        "scale": scale,
        "n0": n0,
        "n0_code": (n0_mantissa, n0_exponent),
        "transmitted": data,
        "bits": bits,
        "equalized": equalized,
        "mu": result["mu"],
        "rho": result["rho"],
        "failed": result["failed"],
        "pivot": result["pivot"],
        "must_load": must_load,
        "may_load": may_load,
        "zero_column": result["zero_column"],
        "clip_sample": clip_sample,
        "clip_channel": clip_channel,
        "excluded": excluded,
        "llrs": llrs,
        "base": result["base"],
        "exceeds": result["exceeds"],
        "residual_norm2": result["residual_norm2"],
        "x_step": result["x_step"],
    }


# MEMORY MAP

class Allocator:
    def __init__(self, base):
        self.next = base

    def take(self, size):
        address = self.next
        self.next = kt_layout.align(address + size, REGION_ALIGN)
        return address


def place_job(image, allocator, job, built, index):
    width, layers = built["width"], job["layers"]
    symbols = kt_layout.DATA_SYMBOLS
    row = width * job["antennas"] * kt_layout.SAMPLE_BYTES
    sample_stride = kt_layout.align(row, kt_layout.SAMPLE_ALIGN)
    channel_stride = kt_layout.align(row, kt_layout.BUFFER_ALIGN)
    regions = []

    sample_address = allocator.take(sample_stride * symbols)
    for t, data in enumerate(kt_layout.sample_rows(built["samples_int"])):
        image.write(sample_address + t * sample_stride, data)
    channel_address = allocator.take(channel_stride * layers)
    for u, data in enumerate(kt_layout.channel_rows(built["channel_int"])):
        image.write(channel_address + u * channel_stride, data)

    widest = max(kt_float.MODULATION_BITS[m] for m in built["modulations"])
    llr_stride = kt_layout.align(width * symbols * widest, kt_layout.BUFFER_ALIGN)
    llr_address = allocator.take(llr_stride * layers)
    image.write(llr_address, bytes([OUTPUT_FILL]) * (llr_stride * layers))
    for u, modulation in enumerate(built["modulations"]):
        size = kt_layout.llr_bytes(width, symbols, kt_float.MODULATION_BITS[modulation])
        regions.append((llr_address + u * llr_stride, size, f"job{index}_llr{u}"))

    fault_size = width * kt_layout.FAULT_ENTRY_BYTES
    fault_address = allocator.take(fault_size)
    image.write(fault_address, bytes([OUTPUT_FILL]) * kt_layout.align(fault_size))
    regions.append((fault_address, fault_size, f"job{index}_fault"))

    status_address = allocator.take(kt_layout.STATUS_BYTES)
    image.write(status_address, bytes([OUTPUT_FILL]) * kt_layout.STATUS_BYTES)
    regions.append((status_address, kt_layout.STATUS_BYTES, f"job{index}_status"))

    scratch_address = 0
    if "dft-s-ofdm" in built["waveforms"]:
        scratch_size = width * symbols * layers * kt_layout.SAMPLE_BYTES
        scratch_address = allocator.take(scratch_size)

    precoder_address = 0
    if job["precoder"]:
        precoder_size = job["rbs"] * kt_layout.precoder_block_bytes(job["antennas"], layers)
        precoder_address = allocator.take(precoder_size)
        image.write(precoder_address, bytes([OUTPUT_FILL]) * precoder_size)
        regions.append((precoder_address, precoder_size, f"job{index}_precoder"))

    fields = dict(job)
    fields.update({
        "job_id": index,
        "precoder": bool(job["precoder"]),
        "modulations": built["modulations"],
        "waveforms": built["waveforms"],
        "n0_mantissa": built["n0_code"][0],
        "n0_exponent": built["n0_code"][1],
        "sample_address": sample_address,
        "sample_stride": sample_stride,
        "channel_address": channel_address,
        "channel_stride": channel_stride,
        "llr_address": llr_address,
        "llr_stride": llr_stride,
        "fault_address": fault_address,
        "status_address": status_address,
        "scratch_address": scratch_address,
        "precoder_address": precoder_address,
    })
    return kt_layout.descriptor(fields), regions


def ring_size(jobs):
    size = 4
    while size < jobs + 1:
        size *= 2
    return size


# OUTPUT FILES

def write_control(path, ring_base, size, jobs, regions):
    """Testbench control file, one item per line, hex without a prefix.

    ring_base <address>, ring_size <entries>, jobs <count>, then one line
    'dump <address> <bytes> <name>' per region the testbench writes out after the run.
    """
    with open(path, "w") as handle:
        handle.write(f"ring_base {ring_base:010x}\n")
        handle.write(f"ring_size {size:x}\n")
        handle.write(f"jobs {jobs:x}\n")
        for address, length, name in regions:
            handle.write(f"dump {address:010x} {length:x} {name}\n")


def write_reference(path, spec, built_jobs, regions):
    arrays = {"spec": np.array(json.dumps(spec)), "jobs": np.array(len(built_jobs))}
    for index, built in enumerate(built_jobs):
        prefix = f"job{index}_"
        for key in ("equalized", "mu", "rho", "failed", "pivot", "must_load", "may_load", "zero_column", "clip_sample", "clip_channel",
                    "excluded", "transmitted", "channel_int", "samples_int", "base", "exceeds",
                    "residual_norm2", "x_step"):
            arrays[prefix + key] = built[key]
        arrays[prefix + "n0"] = np.array(built["n0"])
        arrays[prefix + "scale"] = np.array(built["scale"])
        for u, (layer_bits, layer_llr) in enumerate(zip(built["bits"], built["llrs"])):
            arrays[f"{prefix}bits{u}"] = layer_bits
            arrays[f"{prefix}llr{u}"] = layer_llr
    arrays["regions"] = np.array([f"{a:x} {n:x} {name}" for a, n, name in regions])
    np.savez_compressed(path, **arrays)


def write_case(spec_path, out_dir, seed=None):
    spec = load_spec(spec_path)
    if seed is not None:
        spec["seed"] = seed
    out = pathlib.Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)

    image = kt_layout.MemoryImage()
    allocator = Allocator(DATA_BASE)
    size = ring_size(len(spec["jobs"]))
    built_jobs, regions = [], []
    for index, job in enumerate(spec["jobs"]):
        rng = np.random.default_rng([spec["seed"], index])
        built = build_job(job, rng)
        record, job_regions = place_job(image, allocator, job, built, index)
        image.write(RING_BASE + index * kt_layout.DESCRIPTOR_BYTES, record)
        built_jobs.append(built)
        regions.extend(job_regions)

    image.save(out / "memory.hex")
    write_control(out / "control.txt", RING_BASE, size, len(spec["jobs"]), regions)
    write_reference(out / "reference.npz", spec, built_jobs, regions)
    return spec, built_jobs


def main():
    parser = argparse.ArgumentParser(description="Write the memory image, testbench control file and float reference of one case spec")
    parser.add_argument("spec", help="case spec (JSON)")
    parser.add_argument("out", help="output folder")
    parser.add_argument("--seed", type=int, help="overrides the seed of the spec")
    args = parser.parse_args()
    spec, built_jobs = write_case(args.spec, args.out, args.seed)
    for index, built in enumerate(built_jobs):
        print(f"{spec['name']} job {index}: {built['width']} subcarriers, N0/Es {built['n0']:.4g} LSB^2, "
              f"{int(built['excluded'].sum())} excluded layer-REs, {int(built['failed'].sum())} singular subcarriers, "
              f"{int(built['exceeds'].sum())} steps over the residual bound")


if __name__ == "__main__":
    main()

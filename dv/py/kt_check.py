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

DEFAULT_TARGET_DB = -40.0
DEFAULT_CHECKS = ("symbols", "flags", "status")
MEMORY_CHECKS = ("llr_sign", "flags", "status", "robustness", "dfts_gain", "llr_magnitude", "precoder")
SYMBOL_CHECKS = ("symbols", "report")


class CheckError(Exception):
    pass


# DUMP READERS

def read_symbol_dump(path, shapes):
    """Monitor dump, one line per RE: 'job subcarrier symbol layer I Q' in decimal.

    I and Q are the 16-bit equalized symbol at unit constellation energy 2^12.
    Returns one complex array (W, S, U) per job with NaN where no line arrived.
    A malformed, out-of-range or repeated line raises CheckError.
    """
    values = [np.full(shape, np.nan + 1j * np.nan) for shape in shapes]
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            fields = text.split()
            if not fields or fields[0].startswith("#"):
                continue
            try:
                job, subcarrier, symbol, layer, real, imag = (int(field) for field in fields)
            except ValueError:
                raise CheckError(f"{path}:{number}: cannot parse '{text.strip()}'") from None
            if not 0 <= job < len(shapes):
                raise CheckError(f"{path}:{number}: job {job} is not in the case")
            width, symbols, layers = shapes[job]
            if not (0 <= subcarrier < width and 0 <= symbol < symbols and 0 <= layer < layers):
                raise CheckError(f"{path}:{number}: RE ({subcarrier}, {symbol}, {layer}) outside job {job}")
            if not (-32768 <= real <= 32767 and -32768 <= imag <= 32767):
                raise CheckError(f"{path}:{number}: value outside 16 bits")
            if not np.isnan(values[job][subcarrier, symbol, layer]):
                raise CheckError(f"{path}:{number}: RE ({subcarrier}, {symbol}, {layer}) of job {job} repeated")
            values[job][subcarrier, symbol, layer] = (real + 1j * imag) / kt_layout.SYMBOL_SCALE
    return values


def regions_of(reference):
    regions = {}
    for entry in reference["regions"]:
        address, length, name = str(entry).split()
        regions[name] = (int(address, 16), int(length, 16))
    return regions


# CHECKS

def check_symbols(job_index, measured, reference, target_db):
    expected = reference[f"job{job_index}_equalized"]
    excluded = reference[f"job{job_index}_excluded"]
    missing = np.isnan(measured.real)
    if missing.any():
        raise CheckError(f"job {job_index}: {int(missing.sum())} of {missing.size} REs missing from the symbol dump")
    mask = ~excluded
    error_db = kt_float.mean_error_db(measured, expected, mask)
    per_layer = []
    for u in range(expected.shape[2]):
        if mask[:, :, u].any():
            per_layer.append(f"{kt_float.mean_error_db(measured[:, :, u], expected[:, :, u], mask[:, :, u]):.1f}")
        else:
            per_layer.append("-")
    ok = error_db <= target_db
    print(f"  job {job_index}: mean error {error_db:.2f} dB, target {target_db:.1f} dB, "
          f"{int(excluded.sum())} flagged layer-REs left out, per layer [{' '.join(per_layer)}] dB "
          f"{'PASS' if ok else 'FAIL'}")
    return ok


def check_llr_signs(job_index, memory, reference, regions, layers):
    ok = True
    for u in range(layers):
        bits = reference[f"job{job_index}_bits{u}"]
        address, length = regions[f"job{job_index}_llr{u}"]
        if length != bits.size:
            raise CheckError(f"job {job_index} layer {u}: LLR region holds {length} bytes for {bits.size} bits")
        llr = np.frombuffer(memory.read(address, length), dtype=np.int8)
        wrong = np.sign(llr) != np.where(bits == 0, 1, -1)
        zero = int(np.sum(llr == 0))
        print(f"  job {job_index} layer {u}: {int(wrong.sum())} of {bits.size} LLR signs wrong "
              f"({zero} zero) {'PASS' if not wrong.any() else 'FAIL'}")
        if wrong.any():
            first = np.nonzero(wrong)[0][:8]
            print(f"    first wrong bits at {first.tolist()}: LLR {llr[first].tolist()}, bit {bits[first].tolist()}")
            ok = False
    return ok


def check_faults(job_index, memory, reference, regions, layers, stepped):
    prefix = f"job{job_index}_"
    address, length = regions[f"job{job_index}_fault"]
    width = length // kt_layout.FAULT_ENTRY_BYTES
    entries = kt_layout.unpack_fault_map(memory.read(address, length), width)
    bit = {name: 1 << position for name, position in kt_layout.FAULT_REASONS.items()}
    every = (1 << layers) - 1
    allowed = sum(bit.values()) | kt_layout.FAULT_LAYER_MASK
    problems = []

    for w in range(width):
        entry = int(entries[w])
        mask = entry & kt_layout.FAULT_LAYER_MASK
        clip_sample = reference[prefix + "clip_sample"][w]
        clip_channel = bool(reference[prefix + "clip_channel"][w])
        dead = reference[prefix + "zero_column"][w]
        loaded = bool(entry & (bit["loaded"] | bit["failed"]))
        promoted = bool(entry & bit["promoted"])
        factored = reference[prefix + "base"][w] or promoted
        need = {
            "clip_sample": bool(clip_sample.any()),
            "clip_channel": clip_channel,
            "zero_column": bool(dead.any()),
        }
        if entry & ~allowed:
            problems.append(f"subcarrier {w}: reserved bits set in {entry:#010x}")
            continue
        for name, wanted in need.items():
            if bool(entry & bit[name]) != wanted:
                problems.append(f"subcarrier {w}: {name} {'missing' if wanted else 'unexpected'} in {entry:#010x}")
        # only a factored subcarrier can be loaded, and a base point is never promoted
        if reference[prefix + "must_load"][w] and factored and not loaded:
            problems.append(f"subcarrier {w}: loaded or failed missing in {entry:#010x}")
        if loaded and not (reference[prefix + "may_load"][w] and factored):
            problems.append(f"subcarrier {w}: unexpected loaded or failed in {entry:#010x}, "
                            f"pivot {reference[prefix + 'pivot'][w]:.3g}")
        if promoted and not stepped:
            problems.append(f"subcarrier {w}: promoted in exact mode")
        if promoted and stepped and reference[prefix + "base"][w]:
            problems.append(f"subcarrier {w}: base point promoted")
        if clip_channel or loaded or clip_sample.all():
            expected_mask = every
        else:
            expected_mask = int(sum(1 << int(u) for u in np.nonzero(dead)[0]))
        if mask != expected_mask:
            problems.append(f"subcarrier {w}: LAYERS {mask:#06x}, expected {expected_mask:#06x}")

    print(f"  job {job_index}: {len(problems)} fault-map mismatches {'PASS' if not problems else 'FAIL'}")
    for line in problems[:16]:
        print(f"    {line}")
    return not problems


def check_status(job_index, memory, reference, regions):
    prefix = f"job{job_index}_"
    address, length = regions[f"job{job_index}_status"]
    record = memory.read(address, length)
    word = [int.from_bytes(record[4 * i:4 * i + 4], "little") for i in range(length // 4)]
    code, detail, ring_index = kt_layout.status_code(record)
    clip_sample = reference[prefix + "clip_sample"]
    fault_address, fault_length = regions[f"job{job_index}_fault"]
    entries = kt_layout.unpack_fault_map(memory.read(fault_address, fault_length),
                                         fault_length // kt_layout.FAULT_ENTRY_BYTES).astype(np.int64)
    promoted_bits = ((entries >> kt_layout.FAULT_REASONS["promoted"]) & 1).astype(bool)
    # only a base point or a promoted subcarrier is factored, so only those can be loaded
    factored = reference[prefix + "base"] | promoted_bits
    must_load = reference[prefix + "must_load"] & factored
    may_load = reference[prefix + "may_load"] & factored
    flagged_low = (reference[prefix + "clip_channel"] | reference[prefix + "zero_column"].any(axis=1)
                   | must_load | clip_sample.all(axis=1))
    flagged_high = flagged_low | may_load
    problems = []
    if word[0] != job_index:
        problems.append(f"JOB_ID {word[0]}, expected {job_index}")
    if (code, detail, ring_index) != (kt_layout.STATUS_OK, 0, job_index):
        problems.append(f"code {code} detail {detail} ring index {ring_index}, expected OK at {job_index}")
    if word[4] >> 16 != int(clip_sample.sum()):
        problems.append(f"clipped-sample REs {word[4] >> 16}, expected {int(clip_sample.sum())}")
    if not int(flagged_low.sum()) <= word[4] & 0xFFFF <= int(flagged_high.sum()):
        problems.append(f"flagged subcarriers {word[4] & 0xFFFF}, expected {int(flagged_low.sum())} "
                        f"to {int(flagged_high.sum())}")
    promoted = int(promoted_bits.sum())
    if word[6] != promoted:
        problems.append(f"promotion word {word[6]:#010x}, expected {promoted} PROMOTED entries in the fault map")
    loaded = (word[5] & 0xFFFF) + (word[5] >> 16)
    low, high = int(must_load.sum()), int(may_load.sum())
    if not low <= loaded <= high:
        problems.append(f"loaded and failed subcarriers {loaded}, expected {low} to {high}")
    print(f"  job {job_index}: status {len(problems)} mismatches {'PASS' if not problems else 'FAIL'}")
    for line in problems:
        print(f"    {line}")
    return not problems


# The status gives rho_bar in Q16.4, and mu_bar of the design is rounded to 16 bits, so the
# measured SINR may differ from the float value by one LSB of Q16.4 and 1% of the value.
DFTS_SINR_TOLERANCE = (1 / 16, 0.01)


def check_dfts_gain(job_index, memory, reference, regions, job):
    """The SINR of a DFT-s-OFDM layer is formed once from the allocation-averaged gain. The
    status sum divided by the subcarriers must match rho_bar = mu_bar / (1 - mu_bar) of the float
    model, and must not be the mean of the per-subcarrier SINRs where the two differ."""
    prefix = f"job{job_index}_"
    address, length = regions[f"job{job_index}_status"]
    record = memory.read(address, length)
    mu, rho = reference[prefix + "mu"], reference[prefix + "rho"]
    width = mu.shape[0]
    ok = True
    for u, waveform in enumerate(per_layer_names(job["waveform"], job["layers"])):
        if waveform != "dft-s-ofdm":
            continue
        kept = ~(reference[prefix + "clip_channel"] | reference[prefix + "zero_column"][:, u])
        total = int.from_bytes(record[0x40 + 4 * u:0x44 + 4 * u], "little")
        measured = total / 16 / max(int(kept.sum()), 1)
        average, rho_bar = kt_float.dfts_gain(mu[:, u:u + 1])
        rho_bar = float(rho_bar[0])
        mean_rho = float(np.mean(rho[:, u]))
        limit = DFTS_SINR_TOLERANCE[0] + DFTS_SINR_TOLERANCE[1] * rho_bar
        good = abs(measured - rho_bar) <= limit
        print(f"  job {job_index} layer {u}: SINR {measured:.3f} from the status over {int(kept.sum())} of {width} "
              f"subcarriers, float rho_bar {rho_bar:.3f} (mu_bar {float(average[0]):.4f}), mean of the "
              f"SINRs {mean_rho:.3f}, limit {limit:.3f} {'PASS' if good else 'FAIL'}")
        ok &= good
    return ok


# Design LLRs are rounded to integers, and the equalized symbols, the transform and mu_bar carry
# the design's own rounding, so an LLR may differ from the scaled float value by 1.5 LSB and 3%.
# LLRs whose float value lies near the saturation limit are left out.
LLR_TOLERANCE = (1.5, 0.03)
LLR_COMPARED_BELOW = 120.0


def check_llr_magnitude(job_index, memory, reference, regions, job):
    """LLRs against the float model times the LLR scale, for every layer of the job."""
    scale = kt_layout.unsigned_fixed(job["llr_scale"], 12) / 4096
    ok = True
    for u in range(job["layers"]):
        expected = reference[f"job{job_index}_llr{u}"].reshape(-1) * scale
        address, length = regions[f"job{job_index}_llr{u}"]
        if length != expected.size:
            raise CheckError(f"job {job_index} layer {u}: LLR region holds {length} bytes for {expected.size} LLRs")
        llr = np.frombuffer(memory.read(address, length), dtype=np.int8).astype(float)
        compared = np.abs(expected) < LLR_COMPARED_BELOW
        error = np.abs(llr - expected)
        limit = LLR_TOLERANCE[0] + LLR_TOLERANCE[1] * np.abs(expected)
        outside = compared & (error > limit)
        ratio = float(np.sum(np.abs(llr[compared])) / max(np.sum(np.abs(expected[compared])), 1e-9))
        print(f"  job {job_index} layer {u}: {int(outside.sum())} of {int(compared.sum())} LLRs outside "
              f"{LLR_TOLERANCE[0]} + {LLR_TOLERANCE[1]:.0%} of the float value, largest error "
              f"{float(error[compared].max()) if compared.any() else 0.0:.2f}, magnitude ratio {ratio:.4f} "
              f"{'PASS' if not outside.any() else 'FAIL'}")
        if outside.any():
            first = np.nonzero(outside)[0][:8]
            print(f"    first at {first.tolist()}: LLR {llr[first].tolist()}, float {np.round(expected[first], 2).tolist()}")
            ok = False
    return ok


def per_layer_names(value, layers):
    values = list(value) if isinstance(value, (list, tuple)) else [value] * layers
    return [v.lower() for v in values]


ROBUSTNESS_SHARE = 0.99


def check_robustness(job_index, memory, reference, regions):
    """Subcarriers whose unpromoted step exceeds the residual bound in the float model must be
    promoted or flagged, at least 99% of them. Every miss is printed."""
    prefix = f"job{job_index}_"
    address, length = regions[f"job{job_index}_fault"]
    width = length // kt_layout.FAULT_ENTRY_BYTES
    entries = kt_layout.unpack_fault_map(memory.read(address, length), width).astype(np.int64)
    exceeds = reference[prefix + "exceeds"]
    norm2 = reference[prefix + "residual_norm2"]
    caught = ((entries >> kt_layout.FAULT_REASONS["promoted"]) & 1).astype(bool) | \
        ((entries & kt_layout.FAULT_LAYER_MASK) != 0)
    total = int(exceeds.sum())
    if total == 0:
        print(f"  job {job_index}: no step exceeds the residual bound, so the share cannot be measured FAIL")
        return False
    misses = np.nonzero(exceeds & ~caught)[0]
    share = 1 - len(misses) / total
    ok = share >= ROBUSTNESS_SHARE
    print(f"  job {job_index}: {total - len(misses)} of {total} steps over the residual bound promoted or "
          f"flagged ({100 * share:.2f}%, target {100 * ROBUSTNESS_SHARE:.0f}%), "
          f"{int((caught & ~exceeds & ~reference[prefix + 'base']).sum())} more promoted or flagged "
          f"{'PASS' if ok else 'FAIL'}")
    for w in misses:
        print(f"    miss: job {job_index} subcarrier {w} ||R||_F^2 {norm2[w]:.4g} "
              f"bound {norm2[w] ** 0.5:.4g} fault entry {int(entries[w]):#010x}")
    return ok


# Every user's leak from the other streams, against its own stream, on the downlink H^T W
SUPPRESSION_DB = -20.0


def check_precoder(job_index, memory, reference, regions, job):
    """The exported weights, applied to the downlink channel H^T of subcarrier 6 of every RB,
    deliver each user's own stream with the others at least 20 dB below it. Header flags must
    agree with the fault entry and the input, and the weights of a zero column or a FAILED RB
    must be zero. The error against the double-precision conj(H A^-1) is printed."""
    prefix = f"job{job_index}_"
    antennas, layers, rbs = job["antennas"], job["layers"], job["rbs"]
    address, length = regions[f"job{job_index}_precoder"]
    headers, weights, padding = kt_layout.unpack_precoder(memory.read(address, length), antennas, layers, rbs)
    fault_address, fault_length = regions[f"job{job_index}_fault"]
    entries = kt_layout.unpack_fault_map(memory.read(fault_address, fault_length),
                                         fault_length // kt_layout.FAULT_ENTRY_BYTES).astype(np.int64)
    channel = reference[prefix + "channel_int"].astype(complex)
    picked = channel[kt_float.PRECODER_SUBCARRIER::kt_channels.SUBCARRIERS_PER_RB]
    float_weights, _ = kt_float.precoder(channel, float(reference[prefix + "n0"]))
    subcarriers = np.arange(rbs) * kt_channels.SUBCARRIERS_PER_RB + kt_float.PRECODER_SUBCARRIER
    loaded_bit, failed_bit = 1 << kt_layout.FAULT_REASONS["loaded"], 1 << kt_layout.FAULT_REASONS["failed"]
    problems = []
    worst_leak = worst_plain = worst_error = -np.inf
    best_plain = np.inf
    measured = 0

    for r, k in enumerate(subcarriers):
        header = int(headers[r])
        zero = header >> 16
        want_zero = int(sum(1 << int(u) for u in np.nonzero(reference[prefix + "zero_column"][k])[0]))
        loaded, failed, clipped = bool(header >> 8 & 1), bool(header >> 9 & 1), bool(header >> 10 & 1)
        if any(padding[r]) or header & 0xF800:
            problems.append(f"RB {r}: reserved header bits or header line bytes not zero ({header:#010x})")
        if zero != want_zero:
            problems.append(f"RB {r}: ZERO_COLUMNS {zero:#06x}, expected {want_zero:#06x}")
        if clipped != bool(reference[prefix + "clip_channel"][k]):
            problems.append(f"RB {r}: CLIP_CHANNEL {int(clipped)} against the input")
        if loaded != bool(entries[k] & loaded_bit) or failed != bool(entries[k] & failed_bit):
            problems.append(f"RB {r}: LOADED {int(loaded)} FAILED {int(failed)}, fault entry {int(entries[k]):#010x}")
        valid = [u for u in range(layers) if not zero >> u & 1]
        if failed:
            valid = []
            if header & 0xFF or np.any(weights[r]):
                problems.append(f"RB {r}: FAILED block with EW {header & 0xFF} or a non-zero weight")
        dead = [u for u in range(layers) if u not in valid]
        if dead and np.any(weights[r][:, dead]):
            problems.append(f"RB {r}: non-zero weights of layers {dead} without a valid column")
        if loaded or failed or clipped or len(valid) < 2:
            continue

        block, downlink_channel = weights[r:r + 1][:, :, valid], picked[r:r + 1][:, :, valid]
        own, leak = (v[0] for v in kt_float.stream_power_db(kt_float.downlink(block, downlink_channel)))
        plain_own, plain_leak = (v[0] for v in kt_float.stream_power_db(kt_float.downlink(np.conj(block),
                                                                                          downlink_channel)))
        worst_leak = max(worst_leak, float(np.max(leak - own)))
        worst_plain = max(worst_plain, float(np.max(plain_leak - plain_own)))
        best_plain = min(best_plain, float(np.min(plain_leak - plain_own)))
        reference_block = float_weights[r][:, valid]
        error = np.sum(np.abs(weights[r][:, valid] - reference_block) ** 2) / np.sum(np.abs(reference_block) ** 2)
        worst_error = max(worst_error, 10 * np.log10(max(error, 1e-30)))
        measured += 1
        if np.max(leak - own) > SUPPRESSION_DB:
            user = int(np.argmax(leak - own))
            problems.append(f"RB {r}: user {valid[user]} leak {leak[user] - own[user]:.1f} dB against its own stream")

    if measured == 0:
        problems.append("no RB without flags and with two valid layers, so nothing was measured")
    elif worst_plain <= SUPPRESSION_DB:
        problems.append(f"the weights without the conjugate leak at most {worst_plain:.1f} dB, so the check "
                        "cannot tell them apart")
    print(f"  job {job_index}: precoder, {measured} of {rbs} RBs measured, worst leak {worst_leak:.1f} dB "
          f"(limit {SUPPRESSION_DB:.0f} dB), without the conjugate {best_plain:.1f} to {worst_plain:.1f} dB, "
          f"error against double precision {worst_error:.1f} dB, {len(problems)} problems "
          f"{'PASS' if not problems else 'FAIL'}")
    for line in problems[:16]:
        print(f"    {line}")
    return not problems


def report_symbols(job_index, measured, reference, job):
    """Mean error against the double-precision MMSE, printed without a target."""
    expected = reference[f"job{job_index}_equalized"]
    excluded = reference[f"job{job_index}_excluded"]
    if np.isnan(measured.real).any():
        raise CheckError(f"job {job_index}: {int(np.isnan(measured.real).sum())} REs missing from the symbol dump")
    error_db = kt_float.mean_error_db(measured, expected, ~excluded)
    float_db = kt_float.mean_error_db(reference[f"job{job_index}_x_step"], expected, ~excluded)
    print(f"  job {job_index}: {job['mode']} K {job['terms']} initializer {job['initializer'] + 1}, "
          f"B {job['antennas']} U {job['layers']}: mean error {error_db:.2f} dB "
          f"(float model before promotion {float_db:.2f} dB), "
          f"{int(reference[f'job{job_index}_exceeds'].sum())} float steps over the bound, reported")
    return True


# MAIN

def run(case_dir, symbol_dump=None, memory_dump=None):
    case_dir = pathlib.Path(case_dir)
    with np.load(case_dir / "reference.npz") as stored:
        reference = {key: stored[key] for key in stored.files}
    spec = json.loads(str(reference["spec"]))
    jobs = spec["jobs"]
    print(f"case {spec['name']} seed {spec['seed']}")

    checks = [job.get("check", DEFAULT_CHECKS) for job in jobs]
    measured = memory = None
    if any(name in names for names in checks for name in SYMBOL_CHECKS):
        if symbol_dump is None:
            raise CheckError("the case checks equalized symbols but no symbol dump was given")
        shapes = [reference[f"job{j}_equalized"].shape for j in range(len(jobs))]
        measured = read_symbol_dump(symbol_dump, shapes)
    if any(name in names for names in checks for name in MEMORY_CHECKS):
        if memory_dump is None:
            raise CheckError("the case checks memory but no memory dump was given")
        memory = kt_layout.MemoryImage.load(memory_dump)
    regions = regions_of(reference)

    ok = True
    for index, job in enumerate(jobs):
        for name in checks[index]:
            if name == "symbols":
                target = job.get("target_db", spec.get("target_db", DEFAULT_TARGET_DB))
                ok &= check_symbols(index, measured[index], reference, target)
            elif name == "llr_sign":
                ok &= check_llr_signs(index, memory, reference, regions, job["layers"])
            elif name == "flags":
                ok &= check_faults(index, memory, reference, regions, job["layers"], job["mode"] != "exact")
            elif name == "status":
                ok &= check_status(index, memory, reference, regions)
            elif name == "robustness":
                ok &= check_robustness(index, memory, reference, regions)
            elif name == "dfts_gain":
                ok &= check_dfts_gain(index, memory, reference, regions, job)
            elif name == "llr_magnitude":
                ok &= check_llr_magnitude(index, memory, reference, regions, job)
            elif name == "precoder":
                ok &= check_precoder(index, memory, reference, regions, job)
            elif name == "report":
                ok &= report_symbols(index, measured[index], reference, job)
            else:
                raise CheckError(f"job {index}: unknown check {name}")
    return ok


def main():
    parser = argparse.ArgumentParser(description="Check the design's dumps of one case against its float reference")
    parser.add_argument("case", help="folder written by kt_case.py")
    parser.add_argument("--symbols", help="equalized-symbol dump of the monitor")
    parser.add_argument("--memory", help="memory dump of the regions in control.txt")
    args = parser.parse_args()
    try:
        ok = run(args.case, args.symbols, args.memory)
    except (CheckError, KeyError, OSError, ValueError) as error:
        print(f"ERROR {error}")
        return 2
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

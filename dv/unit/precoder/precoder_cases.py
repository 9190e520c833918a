#!/usr/bin/env python3
"""Inputs, bit-true expected blocks and the floating-point error check of the precoder unit test."""
import argparse
import math
import pathlib
import sys

import numpy as np

import precoder_model as pm

KINDS = ["gauss", "gauss", "spread", "full", "small", "zero", "loaded", "failed", "clip", "twin"]


def quantize(values):
    out = np.clip(np.round(values), -pm.FULL + 1, pm.FULL - 1).astype(int)
    return out


def draw_channel(kind, antennas, layers, rng):
    scale = {"small": 2.0 ** 4, "full": 2.0 ** 14}.get(kind, 2.0 ** rng.uniform(8, 13))
    gains = np.ones(layers)
    if kind == "spread" and layers > 1:
        gains = 10.0 ** (-rng.uniform(0, 2, size=layers))  # up to 40 dB
        gains[rng.integers(0, layers)] = 1.0
    h = (rng.normal(size=(antennas, layers)) + 1j * rng.normal(size=(antennas, layers)))
    h *= scale * np.sqrt(gains) / math.sqrt(2)
    if kind == "full":
        h = np.sign(h.real) * rng.uniform(0.5, 1, h.shape) * pm.FULL + \
            1j * np.sign(h.imag) * rng.uniform(0.5, 1, h.shape) * pm.FULL
    if kind == "twin" and layers > 1:
        h[:, 1] = h[:, 0]
    re, im = quantize(h.real), quantize(h.imag)
    if kind == "zero":
        dead = rng.integers(0, layers)
        re[:, dead] = 0
        im[:, dead] = 0
    if kind == "clip":
        re[rng.integers(0, antennas), rng.integers(0, layers)] = pm.FULL
    return [[(int(re[b, j]), int(im[b, j])) for j in range(layers)] for b in range(antennas)]


def noise_field(h, snr_db, kind):
    """NOISE mantissa and exponent for a per-layer SNR, in LSB^2 of H."""
    if kind in ("twin", "loaded"):
        return 0, 0
    power = np.mean([abs(complex(*v)) ** 2 for row in h for v in row]) or 1.0
    value = power / 10.0 ** (snr_db / 10)
    exp = math.floor(math.log2(value)) - 15
    return min(int(round(value / 2.0 ** exp)), 0xFFFF), exp


def rounded_inverse(scaled, layers, zero, loaded):
    """X and xe: the correctly rounded inverse of A' (loaded when asked) in the Cholesky format."""
    a = np.zeros((layers, layers), dtype=complex)
    for i in range(layers):
        for j in range(i, layers):
            a[i, j] = complex(*scaled[i][j]) / 2.0 ** 17
            a[j, i] = np.conj(a[i, j])
    if loaded:
        a += np.eye(layers) * pm.LOADING / 2.0 ** 17
    inv = np.linalg.inv(a)
    for l in range(layers):
        if zero[l]:
            inv[l, :] = 0
            inv[:, l] = 0
            inv[l, l] = 1.0 / a[l, l].real
    top = max(max(abs(v.real), abs(v.imag)) for v in inv.flatten())
    xe = math.floor(math.log2(top)) + 1 - 17
    x = [[(0, 0)] * layers for _ in range(layers)]
    for i in range(layers):
        for j in range(i, layers):
            v = inv[i, j] / 2.0 ** xe
            x[i][j] = (pm.sat(math.floor(v.real + 0.5), 18), pm.sat(math.floor(v.imag + 0.5), 18))
        x[i][i] = (x[i][i][0], 0)
    return x, xe


def make_case(kind, antennas, layers, rng):
    h = draw_channel(kind, antennas, layers, rng)
    snr_db = rng.uniform(0, 30)
    n0_mant, n0_exp = noise_field(h, snr_db, kind)
    eh = pm.ingress_exponent(h, antennas, layers)
    hp = [[(re << eh, im << eh) for re, im in row] for row in h]
    zero = [all(hp[b][j] == (0, 0) for b in range(antennas)) for j in range(layers)]
    nq = pm.aligned_noise(n0_mant, n0_exp, eh)
    exps, scaled = pm.layer_scale(pm.gram(hp, antennas, layers, nq), layers, zero)
    loaded = kind in ("loaded", "twin")
    failed = kind == "failed"
    if failed:
        x, xe = [[(0, 0)] * layers for _ in range(layers)], 0
    else:
        x, xe = rounded_inverse(scaled, layers, zero, loaded)
    clip = any(v in (pm.FULL, -pm.FULL - 1) for row in h for pair in row for v in pair)
    return {"kind": kind, "antennas": antennas, "layers": layers, "h": h, "hp": hp, "eh": eh,
            "n0": (n0_mant, n0_exp),
            "nq": nq, "exps": exps, "zero": zero, "x": x, "xe": xe, "loaded": int(loaded),
            "failed": int(failed), "clip": int(clip)}


def make_edge_case(antennas, layers, rng):
    """Inputs anywhere in their formats, not from a real channel: bit-exact checks only.

    X mantissas are saturated symmetrically, as every 18-bit value of the datapath is."""
    def value(bits, symmetric):
        top = 1 << (bits - 1)
        low = -top + 1 if symmetric else -top
        return int(rng.choice([low, -top + 1, top - 1, 0, int(rng.integers(low, top))]))

    hp = [[(value(16, False), value(16, False)) for _ in range(layers)] for _ in range(antennas)]
    x = [[(0, 0)] * layers for _ in range(layers)]
    for i in range(layers):
        for j in range(i, layers):
            x[i][j] = (value(18, True), 0 if i == j else value(18, True))
    failed = int(rng.integers(0, 6) == 0)
    if failed:
        x = [[(0, 0)] * layers for _ in range(layers)]
    zero = [bool(rng.integers(0, 5) == 0) for _ in range(layers)]
    return {"kind": "edge", "antennas": antennas, "layers": layers, "hp": hp,
            "eh": int(rng.integers(0, 15)), "nq": 0, "n0": (0, 0),
            "exps": [int(rng.choice([0, 1, 17, 18, 19, 20, int(rng.integers(0, 21))]))
                     for _ in range(layers)],
            "zero": zero, "x": x, "xe": int(rng.integers(-60, 11)),
            "loaded": int(not failed and rng.integers(0, 2) == 0), "failed": failed,
            "clip": int(rng.integers(0, 2))}


def reference(case):
    """Double-precision conj(H A^-1) in the reciprocal of the channel LSB, with kappa and T."""
    antennas, layers = case["antennas"], case["layers"]
    valid = [i for i in range(layers) if not case["zero"][i]]
    h = np.array([[complex(*v) for v in row] for row in case["hp"]])[:, valid]
    a = h.conj().T @ h + case["nq"] * np.eye(len(valid))
    exps = np.array([case["exps"][i] for i in valid], dtype=float)
    if case["loaded"]:
        a += np.diag(pm.LOADING * 2.0 ** (2 * exps - 17))
    inv = np.linalg.inv(a)
    w = np.zeros((antennas, layers), dtype=complex)
    w[:, valid] = np.conj(h @ inv) * 2.0 ** case["eh"]
    scale = np.diag(2.0 ** -exps)
    kappa = np.linalg.cond(scale @ a @ scale)
    bound_t = 2.0 ** case["eh"] * math.sqrt(np.trace(inv).real)
    return w, kappa, bound_t


def error_check(case, ew, weights):
    """Error against the reference and the bound of doc/arithmetic.rst, or None where not claimed."""
    antennas, layers = case["antennas"], case["layers"]
    out = np.array([[complex(*v) for v in row] for row in weights]) * 2.0 ** ew
    if all(case["zero"]):
        return np.linalg.norm(out), 0.0, 0.0
    w, kappa, bound_t = reference(case)
    if kappa ** 1.5 * layers * 2.0 ** -14.5 > 1 / 8:
        return None
    eps = kappa ** 1.5 * layers * 2.0 ** -14.5 + kappa ** 0.5 * layers * 2.0 ** -15.5 + \
        (kappa * antennas * layers) ** 0.5 * 2.0 ** -15.5
    bound = eps * bound_t + math.sqrt(antennas * layers / 2) * 2.0 ** ew
    error = np.linalg.norm(out - w)
    return error, bound, np.linalg.norm(w)


def plan(seed):
    """Groups of RBs as (name, stall, [(kind, antennas, layers)]). Stall 1 stalls every link at random,
    and stall 2 also holds the output back in long windows."""
    rng = np.random.default_rng(seed + 1000)
    sweep = []
    for n, kind in enumerate(KINDS * 2):
        antennas = [16, 32, 64][n % 3]
        layers = [1, 2, 8, 16, 5, 12, 3, 16, 11, 7][n % 10]
        sweep.append((kind, antennas, min(layers, antennas)))
    mix = []
    for _ in range(40):
        antennas = int(rng.choice([16, 32, 64]))
        mix.append((str(rng.choice(KINDS)), antennas, int(rng.integers(1, min(16, antennas) + 1))))
    after = [("gauss", 16, 1), ("spread", 64, 16), ("failed", 32, 4), ("gauss", 64, 3)]
    engine = [("gauss", 64, 8), ("gauss", 64, 16), ("spread", 64, 8), ("spread", 32, 16),
              ("full", 64, 12), ("small", 16, 4), ("zero", 32, 6), ("twin", 64, 4),
              ("twin", 16, 16), ("clip", 32, 2), ("gauss", 16, 16), ("gauss", 32, 1)]
    edge = []
    for _ in range(16):
        antennas = int(rng.choice([16, 32, 64]))
        edge.append(("edge", antennas, int(rng.integers(1, min(16, antennas) + 1))))
    return [("sweep", 0, sweep), ("random", 1, mix), ("edge", 1, edge), ("rate8", 0, [("gauss", 64, 8)] * 10),
            ("rate16", 0, [("gauss", 64, 16)] * 10), ("steady", 0, [("gauss", 64, 16)] * 6),
            ("after", 0, after), ("abort", 1, [("gauss", 32, 8)] * 6), ("engine", 1, engine),
            ("backlog", 2, [("gauss", 64, 8), ("spread", 32, 4), ("gauss", 16, 16), ("gauss", 64, 3)] * 2)]


def pairs(values):
    return " ".join(f"{re} {im}" for re, im in values)


def full_rows(x, layers):
    """X as full Hermitian rows, from a matrix whose upper triangle is valid."""
    return [[x[j][i] if j <= i else (x[i][j][0], -x[i][j][1]) for i in range(layers)]
            for j in range(layers)]


def write_cases(path, groups):
    lines = []
    for name, stall, cases in groups:
        lines.append(f"G {name} {stall} {len(cases)}")
        for case in cases:
            layers = case["layers"]
            zero_mask = sum(1 << i for i in range(layers) if case["zero"][i])
            lines.append(f"R {case['tag']} {case['rb']} {case['antennas']} {layers} {case['eh']} "
                         f"{case['xe']} {case['loaded']} {case['failed']} {case['clip']} "
                         f"{zero_mask} {case['kind']}")
            lines.append("N " + " ".join(str(e) for e in case["exps"]) + f" {case['nq']}")
            lines.append(f"Q {case['n0'][0]} {case['n0'][1]}")
            lines += ["H " + pairs(row) for row in case["hp"]]
            lines += ["X " + pairs(row) for row in full_rows(case["x"], layers)]
            lines.append(f"W {case['header']} {case['ew']}")
            lines += ["V " + pairs(row) for row in case["weights"]]
    lines.append("E")
    path.write_text("\n".join(lines) + "\n")


def generate(out_dir, seed):
    rng = np.random.default_rng(seed)
    groups = []
    for index, (name, stall, rbs) in enumerate(plan(seed)):
        cases = []
        for rb, (kind, antennas, layers) in enumerate(rbs):
            if kind == "twin" and layers < 2:
                layers = 2
            if kind == "edge":
                case = make_edge_case(antennas, layers, rng)
            else:
                case = make_case(kind, antennas, layers, rng)
            case["tag"], case["rb"] = index % 4, rb
            case["header"], case["ew"], case["weights"] = pm.precode(case)
            cases.append(case)
        groups.append((name, stall, cases))
    write_cases(out_dir / "cases.txt", groups)


def read_groups(path):
    """Groups of the case file with their RBs, inputs and expected blocks, in file order."""
    groups = []
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields or fields[0] == "E":
            continue
        tag, values = fields[0], fields[1:]
        rbs = groups[-1][2] if groups else None
        if tag == "G":
            groups.append((values[0], int(values[1]), []))
        elif tag == "R":
            numbers = [int(v) for v in values[:10]]
            rbs.append({"group": groups[-1][0], "tag": numbers[0], "rb": numbers[1],
                        "antennas": numbers[2], "layers": numbers[3], "eh": numbers[4],
                        "xe": numbers[5], "loaded": numbers[6], "failed": numbers[7],
                        "clip": numbers[8], "zero": [bool(numbers[9] >> i & 1)
                                                     for i in range(numbers[3])],
                        "kind": values[10], "hp": [], "x": [], "weights": []})
        elif tag == "N":
            rbs[-1]["exps"] = [int(v) for v in values[:-1]]
            rbs[-1]["nq"] = int(values[-1])
        elif tag == "Q":
            rbs[-1]["n0"] = (int(values[0]), int(values[1]))
        elif tag in ("H", "X", "V"):
            numbers = [int(v) for v in values]
            row = list(zip(numbers[0::2], numbers[1::2]))
            rbs[-1]["hp" if tag == "H" else "x" if tag == "X" else "weights"].append(row)
        elif tag == "W":
            rbs[-1]["header"], rbs[-1]["ew"] = int(values[0]), int(values[1])
        else:
            sys.exit(f"precoder check: unparsed line {line[:40]}")
    return groups


def read_cases(path):
    return [case for _, _, cases in read_groups(path) for case in cases]


def refresh(out_dir):
    """Take the Cholesky engine's inverses from the C++ model and recompute the expected blocks."""
    groups = read_groups(out_dir / "cases.txt")
    engine = {}
    current = None
    for line in (out_dir / "engine.txt").read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "I" and len(fields) == 5:
            current = [int(v) for v in fields[2:]] + [[]]
            engine[int(fields[1])] = current
        elif fields[0] == "X" and current is not None:
            numbers = [int(v) for v in fields[1:]]
            current[3].append(list(zip(numbers[0::2], numbers[1::2])))
        else:
            sys.exit(f"precoder refresh: unparsed line {line[:40]}")
    used = 0
    for name, _, cases in groups:
        for case in cases:
            if name == "engine":
                if case["rb"] not in engine:
                    sys.exit(f"precoder refresh: no inverse for RB {case['rb']}")
                case["xe"], case["loaded"], case["failed"], case["x"] = engine[case["rb"]]
                used += 1
            case["header"], case["ew"], case["weights"] = pm.precode(case)
    if used == 0 or used != len(engine):
        sys.exit(f"precoder refresh: {used} RBs of the engine group, {len(engine)} inverses")
    write_cases(out_dir / "cases.txt", groups)


def read_output(path):
    """Blocks received by the testbench: group, RB index and the words of each line."""
    blocks = {}
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        if fields[0] != "L" or len(fields) != 20:
            sys.exit(f"precoder check: unparsed output line {line[:40]}")
        group, rb, index = fields[1], int(fields[2]), int(fields[3])
        blocks.setdefault((group, rb), {})[index] = [int(v) for v in fields[4:]]
    return blocks


def signed16(value):
    return value - (1 << 16) if value >= 1 << 15 else value


def check(out_dir):
    rbs = read_cases(out_dir / "cases.txt")
    blocks = read_output(out_dir / "output.txt")
    failures = 0
    claimed = 0
    unclaimed = 0
    worst = 0.0
    edge = 0
    engine_ratios = []
    for case in rbs:
        key = (case["group"], case["rb"])
        if case["group"] == "abort":
            continue
        if key not in blocks:
            print(f"precoder check: no block for {key}")
            failures += 1
            continue
        lines = blocks[key]
        antennas, layers = case["antennas"], case["layers"]
        if sorted(lines) != list(range(1 + antennas * layers // 16)):
            print(f"precoder check: block {key} has lines {sorted(lines)}")
            failures += 1
            continue
        header = lines[0][0]
        ew = header & 0xFF
        ew = ew - 256 if ew >= 128 else ew
        words = [w for index in range(1, len(lines)) for w in lines[index]]
        weights = [[(signed16(words[b * layers + i] & 0xFFFF), signed16(words[b * layers + i] >> 16))
                    for i in range(layers)] for b in range(antennas)]
        if header != case["header"] or weights != case["weights"] or any(lines[0][1:]):
            print(f"precoder check: block {key} differs from the bit-true model")
            failures += 1
        if case["kind"] == "edge":
            edge += 1
            continue
        if case["failed"]:
            continue
        result = error_check(case, ew, weights)
        if case["group"] == "engine":
            # The bound is stated for correctly rounded inverses, so the engine's
            # inverses are measured against it and not held to it.
            if result is not None and result[1] > 0:
                engine_ratios.append(result[0] / result[1])
            continue
        if result is None:
            unclaimed += 1
            continue
        error, bound, _ = result
        claimed += 1
        if error > bound:
            print(f"precoder check: block {key} ({case['kind']}, B {antennas}, U {layers}) error "
                  f"{error:.4g} above the bound {bound:.4g}")
            failures += 1
        elif bound > 0:
            worst = max(worst, error / bound)
    print(f"precoder check: {claimed} blocks within the error bound (largest error {worst:.3f} of "
          f"the bound), {unclaimed} outside the bound's range of kappa, {edge} of arbitrary inputs "
          f"held bit-exact only, {failures} failures")
    if engine_ratios:
        print(f"precoder check: inverses of the Cholesky engine, {len(engine_ratios)} blocks in the "
              f"bound's range, largest error {max(engine_ratios):.3f} of the bound for correctly "
              f"rounded inverses, {sum(r > 1 for r in engine_ratios)} above it")
    if claimed < (len(rbs) - edge) // 2:
        print("precoder check: fewer than half of the blocks are in the bound's range")
        failures += 1
    return failures == 0


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["generate", "refresh", "check"])
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.command == "generate":
        args.folder.mkdir(parents=True, exist_ok=True)
        generate(args.folder, args.seed)
    elif args.command == "refresh":
        refresh(args.folder)
    elif not check(args.folder):
        sys.exit(1)

"""Bit-true model of kt_idft, written from the section "Transform-precoding IDFT" of doc/arithmetic.rst."""
import math

RADICES = (10, 9, 8, 6, 5, 4, 3, 2)
STAGES = 4
MANT_W = 23
STORE_W = 21
FRAC = 19
UNIT = 1 << FRAC
PHASE_BITS = 32
COARSE_BITS = 10
FINE_BITS = 10


def rb_counts():
    counts = []
    for n in range(1, 271):
        rest = n
        for prime in (2, 3, 5):
            while rest % prime == 0:
                rest //= prime
        if rest == 1:
            counts.append(n)
    return counts


def rnd(value, shift):
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << (-shift)


def rne(value, shift):
    return (value + (1 << (shift - 1)) - 1 + ((value >> shift) & 1)) >> shift


def sat(value, width):
    limit = (1 << (width - 1)) - 1
    return max(-limit, min(limit, value))


def fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def round_half_up(value):
    return math.floor(value + 0.5)


def nbits(value):
    return value.bit_length()


def fold(value):
    return value if value >= 0 else -value - 1


def radices(length):
    found = []
    while length > 1:
        radix = next(r for r in RADICES if length % r == 0)
        found.append(radix)
        length //= radix
    return found + [1] * (STAGES - len(found))


def growth(radix):
    if radix == 1:
        return 0
    shift = 0
    while 4 ** shift < 2 * radix * radix:
        shift += 1
    return shift


def norm(length):
    shift = 0
    while (1 << shift) ** 2 < length:
        shift += 1
    mantissa = round_half_up(2 ** (16 + shift) / math.sqrt(length))
    return mantissa, shift


def stage_params(length):
    params = []
    done = 1
    for radix in radices(length):
        after = done * radix
        params.append({
            "radix": radix,
            "span": length // after,
            "count": done,
            "out_stride": length // radix,
            "growth": growth(radix),
            "phase_step": round_half_up(2 ** PHASE_BITS / after) % (1 << PHASE_BITS),
        })
        done = after
    return params


def coarse_quarter(index):
    angle = 2 * math.pi * index / (1 << COARSE_BITS)
    return round_half_up(UNIT * math.cos(angle)), round_half_up(UNIT * math.sin(angle))


def coarse(index):
    re, im = coarse_quarter(index % (1 << (COARSE_BITS - 2)))
    for _ in range(index >> (COARSE_BITS - 2)):
        re, im = -im, re
    return re, im


def fine(index):
    angle = 2 * math.pi * index / (1 << (COARSE_BITS + FINE_BITS))
    return round_half_up(UNIT * math.cos(angle)), round_half_up(UNIT * math.sin(angle))


def butterfly_constant(radix, exponent):
    angle = 2 * math.pi * exponent / radix
    return round_half_up(UNIT * math.cos(angle)), round_half_up(UNIT * math.sin(angle))


def twiddle(phase):
    index = ((phase + (1 << (PHASE_BITS - COARSE_BITS - FINE_BITS - 1)))
             >> (PHASE_BITS - COARSE_BITS - FINE_BITS)) % (1 << (COARSE_BITS + FINE_BITS))
    c_re, c_im = coarse(index >> FINE_BITS)
    f_re, f_im = fine(index % (1 << FINE_BITS))
    return rnd(c_re * f_re - c_im * f_im, FRAC), rnd(c_re * f_im + c_im * f_re, FRAC)


def cmul_rnd(a, b, shift):
    return (rnd(a[0] * b[0] - a[1] * b[1], shift), rnd(a[0] * b[1] + a[1] * b[0], shift))


def headroom(values):
    mask = 0
    for re, im in values:
        mask |= fold(re) | fold(im)
    return 0 if mask == 0 else MANT_W - 1 - nbits(mask)


def stage(values, param, exponent):
    length = len(values)
    radix, span, count = param["radix"], param["span"], param["count"]
    shift = headroom(values)
    out = [None] * length
    for n0 in range(count):
        for m in range(span):
            base = m + radix * span * n0
            z = []
            for p in range(radix):
                re, im = values[base + span * p]
                v = (re << shift, im << shift)
                w = twiddle((n0 * p * param["phase_step"]) % (1 << PHASE_BITS))
                z.append(cmul_rnd(v, w, FRAC))
            for q in range(radix):
                acc_re, acc_im = 0, 0
                for p in range(radix):
                    c = butterfly_constant(radix, (q * p) % radix)
                    acc_re += z[p][0] * c[0] - z[p][1] * c[1]
                    acc_im += z[p][0] * c[1] + z[p][1] * c[0]
                fine = FRAC + param["growth"]
                x = (rne(acc_re, fine), rne(acc_im, fine))
                if not all(fits(part, STORE_W) for part in x):
                    coarse = MANT_W - STORE_W
                    x = (rne(acc_re, fine + coarse) << coarse, rne(acc_im, fine + coarse) << coarse)
                assert all(fits(part, MANT_W) for part in x)
                out[m + span * n0 + param["out_stride"] * q] = x
    return out, exponent - shift + param["growth"]


def idft(points, rb_count):
    """points: list of (I, Q) 16-bit integers, frequency first. Returns the output points."""
    length = 12 * rb_count
    assert len(points) == length
    values, exponent = list(points), 0
    for param in stage_params(length):
        values, exponent = stage(values, param, exponent)
    mantissa, shift = norm(length)
    out_shift = 16 + shift - exponent
    assert out_shift > 0
    return [(sat(rnd(re * mantissa, out_shift), 16), sat(rnd(im * mantissa, out_shift), 16))
            for re, im in values]

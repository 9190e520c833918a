import numpy as np
from py3gpp.nrSymbolModulate import nrSymbolModulate

import kt_float

SUBCARRIERS_PER_RB = 12
FFT_SIZE = 4096
FULL_SCALE = 32768
SAMPLE_MAX = 32767
SAMPLE_MIN = -32768
ANTENNA_COUNTS = (16, 32, 64)
MAX_LAYERS = 16


def check_size(antennas, layers):
    if antennas not in ANTENNA_COUNTS:
        raise ValueError(f"antennas must be one of {ANTENNA_COUNTS}, got {antennas}")
    if not 1 <= layers <= MAX_LAYERS:
        raise ValueError(f"layers must be 1 to {MAX_LAYERS}, got {layers}")


def complex_normal(rng, shape):
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)


# CHANNEL MODELS
# Every generator returns H of shape (W, B, U) with unit average power per entry.

def rayleigh(rng, width, antennas, layers):
    check_size(antennas, layers)
    return complex_normal(rng, (width, antennas, layers))


def exponential_profile(delay_spread, fft_size=FFT_SIZE, span=10.0):
    """Tap powers of an exponential power-delay profile on the sample grid of one OFDM symbol.

    delay_spread is the rms delay spread as a fraction of the useful symbol time.
    The decay constant is solved on the discrete grid, so the returned profile
    has exactly the requested rms spread, not only its continuous-time limit.
    """
    target = delay_spread * fft_size
    if target <= 0:
        return np.ones(1)
    taps = max(2, int(np.ceil(span * target)) + 1)
    delay = np.arange(taps)

    def rms(decay):
        power = np.exp(-delay / decay)
        power /= power.sum()
        mean = np.sum(power * delay)
        return np.sqrt(np.sum(power * delay ** 2) - mean ** 2)

    low, high = 1e-3, 4.0 * target
    while rms(high) < target:
        high *= 2
    for _ in range(100):
        middle = 0.5 * (low + high)
        if rms(middle) < target:
            low = middle
        else:
            high = middle
    power = np.exp(-delay / (0.5 * (low + high)))
    return power / power.sum()


def rms_delay_spread(profile, fft_size=FFT_SIZE):
    """rms delay spread of a tap-power profile, as a fraction of the symbol."""
    power = np.asarray(profile, dtype=float) / np.sum(profile)
    delay = np.arange(power.size)
    mean = np.sum(power * delay)
    return np.sqrt(np.sum(power * delay ** 2) - mean ** 2) / fft_size


def multipath(rng, width, antennas, layers, delay_spread, fft_size=FFT_SIZE):
    """Tapped-delay-line channel with an exponential profile, transformed to the first width subcarriers."""
    check_size(antennas, layers)
    if width > fft_size:
        raise ValueError("allocation is wider than the FFT")
    profile = exponential_profile(delay_spread, fft_size)
    taps = complex_normal(rng, (profile.size, antennas, layers)) * np.sqrt(profile)[:, None, None]
    return np.fft.fft(taps, n=fft_size, axis=0)[:width]


def ill_conditioned(rng, width, antennas, layers, condition):
    """Channel whose Gram matrix H^H H has 2-norm condition number 'condition' at every subcarrier.

    Singular values of H are spaced geometrically from 1 down to 1/sqrt(condition)
    between random unitary bases, so the columns are strongly correlated.
    """
    check_size(antennas, layers)
    if condition < 1:
        raise ValueError("condition number must be at least 1")
    channel = np.empty((width, antennas, layers), dtype=complex)
    singular = np.sqrt(condition) ** (-np.linspace(0.0, 1.0, layers)) if layers > 1 else np.ones(1)
    singular *= np.sqrt(antennas * layers / np.sum(singular ** 2))
    for w in range(width):
        left, _ = np.linalg.qr(complex_normal(rng, (antennas, layers)))
        right, _ = np.linalg.qr(complex_normal(rng, (layers, layers)))
        channel[w] = (left * singular) @ np.conj(right.T)
    return channel


def correlate(rng, channel, condition):
    """Mix the layers by one fixed matrix of 2-norm condition number sqrt(condition), so that H^H H
    becomes worse conditioned by up to that factor while staying smooth in frequency."""
    layers = channel.shape[2]
    if condition < 1:
        raise ValueError("condition number must be at least 1")
    singular = np.sqrt(condition) ** (-np.linspace(0.0, 1.0, layers)) if layers > 1 else np.ones(1)
    singular *= np.sqrt(layers / np.sum(singular ** 2))
    left, _ = np.linalg.qr(complex_normal(rng, (layers, layers)))
    right, _ = np.linalg.qr(complex_normal(rng, (layers, layers)))
    return channel @ ((left * singular) @ np.conj(right.T))


def near_far(channel, spread_db):
    """Scale layer powers evenly in dB from 0 (layer 0) down to -spread_db (last layer)."""
    layers = channel.shape[2]
    power_db = -np.linspace(0.0, spread_db, layers) if layers > 1 else np.zeros(1)
    return channel * 10 ** (power_db / 20)[None, None, :]


def channel_step(channel, other, first):
    """Replace the channel by an independent one from subcarrier 'first' on."""
    stepped = channel.copy()
    stepped[first:] = other[first:]
    return stepped


def fade(channel, first, fade_db):
    """Weaken every layer by fade_db from subcarrier 'first' on."""
    faded = channel.copy()
    faded[first:] *= 10 ** (-fade_db / 20)
    return faded


def identical_users(channel, source, copy):
    """Give layer 'copy' exactly the channel of layer 'source'."""
    result = channel.copy()
    result[:, :, copy] = channel[:, :, source]
    return result


def zero_column(channel, layer, first=0, last=None):
    """Zero the channel column of one layer over subcarriers first to last (exclusive)."""
    result = channel.copy()
    result[first:last, :, layer] = 0
    return result


def gram_condition(channel):
    """2-norm condition number of H^H H per subcarrier."""
    singular = np.linalg.svd(channel, compute_uv=False)
    return (singular[:, 0] / singular[:, -1]) ** 2


def layer_power_db(channel):
    """Mean power of every layer's channel entries, in dB."""
    return 10 * np.log10(np.mean(np.abs(channel) ** 2, axis=(0, 1)))


# SYMBOLS AND NOISE

def random_symbols(rng, width, symbols, modulations):
    """Random QAM symbols, one modulation per layer, from random bits.

    Returns the symbols (W, S, U) and the bits of every layer in NR order
    (symbol, then subcarrier, then bit) as a list of uint8 arrays.
    """
    layers = len(modulations)
    values = np.empty((width, symbols, layers), dtype=complex)
    bits = []
    for u, modulation in enumerate(modulations):
        per_symbol = kt_float.MODULATION_BITS[modulation.lower()]
        layer_bits = rng.integers(0, 2, size=symbols * width * per_symbol, dtype=np.uint8)
        # py3gpp forms 1 - 2b, which wraps for unsigned bits, so the bits go in as int64
        mapped = nrSymbolModulate(layer_bits.astype(np.int64), modulation.lower())
        values[:, :, u] = mapped.reshape(symbols, width).T
        bits.append(layer_bits)
    return values, bits


def noise_power(snr_db):
    """N0 for unit-energy symbols on a channel of unit average entry power, per receive antenna and layer."""
    return 10 ** (-snr_db / 10)


def receive(rng, channel, symbols, n0):
    """Samples y = H x + n of shape (W, S, B) for symbols of shape (W, S, U)."""
    clean = symbols @ np.swapaxes(channel, 1, 2)
    return clean + np.sqrt(n0) * complex_normal(rng, clean.shape)


# QUANTIZATION

def peak(values):
    values = np.asarray(values)
    return max(np.max(np.abs(values.real)), np.max(np.abs(values.imag)))


def quantize(channel, samples, backoff_db=12.0):
    """Quantize H and y with one common scale to 16-bit signed I and Q integers.

    The scale places the larger I or Q peak of H and y at -backoff_db dBFS, so a
    negative back-off overdrives the converter and clips. Sharing one scale keeps
    y = H x + n in the same LSB units, so the equalized symbols keep unit energy.
    Returns the integer channel, the integer samples and the scale in LSB per unit.
    """
    scale = FULL_SCALE * 10 ** (-backoff_db / 20) / max(peak(channel), peak(samples))
    return to_integer(channel * scale), to_integer(samples * scale), scale


def to_integer(values):
    def part(x):
        return np.clip(np.round(x), SAMPLE_MIN, SAMPLE_MAX).astype(np.int32)
    return part(values.real) + 1j * part(values.imag)


def clipped(values):
    """True where the I or Q part sits at a rail (-32768 or +32767)."""
    rail = lambda x: (x == SAMPLE_MIN) | (x == SAMPLE_MAX)
    return rail(values.real) | rail(values.imag)

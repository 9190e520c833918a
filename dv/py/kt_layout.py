import numpy as np

LINE_BYTES = 64
ADDRESS_BITS = 40
DESCRIPTOR_BYTES = 256
STATUS_BYTES = 128
STATUS_ALIGN = 64
SAMPLE_ALIGN = 128              # SMP_ADDR and SMP_STRIDE
BUFFER_ALIGN = 64               # CHN, LLR and FAULT addresses and strides
SAMPLE_BYTES = 4                # I in bits 15:0, Q in bits 31:16
FAULT_ENTRY_BYTES = 4
DATA_SYMBOLS = 12
SYMBOL_SCALE = 1 << 12          # equalized symbols, unit constellation energy

ANTENNA_CODES = {16: 0, 32: 1, 64: 2}
MODES = {"exact": 0, "adaptive": 1, "approximate": 2}
MODULATION_CODES = {"qpsk": 0, "16qam": 1, "64qam": 2, "256qam": 3}
WAVEFORMS = ("cp-ofdm", "dft-s-ofdm")

# DESCRIPTOR WORDS
WORD_CFG = 0x00
WORD_JOB_ID = 0x04
WORD_ALLOC = 0x08
WORD_NOISE = 0x0C
WORD_TAU = 0x10
WORD_LLR_SCALE = 0x14
WORD_MOD_LO = 0x18
WORD_MOD_HI = 0x1C
WORD_WAVEFORM = 0x20
WORD_ALPHA = 0x24
WORD_SMP_ADDR = 0x28
WORD_SMP_STRIDE = 0x30
WORD_CHN_ADDR = 0x38
WORD_CHN_STRIDE = 0x40
WORD_LLR_ADDR = 0x48
WORD_LLR_STRIDE = 0x50
WORD_FAULT_ADDR = 0x58
WORD_STATUS_ADDR = 0x60
WORD_SCRATCH_ADDR = 0x68
WORD_PRECODER_ADDR = 0x78

# FAULT ENTRY
FAULT_LAYER_MASK = 0xFFFF
FAULT_REASONS = {
    "clip_sample": 16,
    "clip_channel": 17,
    "zero_column": 18,
    "loaded": 19,
    "failed": 20,
    "promoted": 21,
}

# STATUS RECORD
STATUS_OK = 0
STATUS_WRITE_ERROR = 5


def align(value, boundary=LINE_BYTES):
    return (value + boundary - 1) // boundary * boundary


# MEMORY IMAGE

class MemoryImage:
    """Sparse byte memory kept as 64-byte lines."""

    def __init__(self):
        self.lines = {}

    def write(self, address, data):
        data = bytes(data)
        if address < 0 or address + len(data) > 1 << ADDRESS_BITS:
            raise ValueError(f"address {address:#x} outside the {ADDRESS_BITS}-bit space")
        offset = 0
        while offset < len(data):
            line = (address + offset) // LINE_BYTES * LINE_BYTES
            start = address + offset - line
            count = min(LINE_BYTES - start, len(data) - offset)
            buffer = self.lines.setdefault(line, bytearray(LINE_BYTES))
            buffer[start:start + count] = data[offset:offset + count]
            offset += count

    def read(self, address, length):
        out = bytearray(length)
        offset = 0
        while offset < length:
            line = (address + offset) // LINE_BYTES * LINE_BYTES
            start = address + offset - line
            count = min(LINE_BYTES - start, length - offset)
            if line not in self.lines:
                raise KeyError(f"line {line:#012x} missing from the memory dump")
            out[offset:offset + count] = self.lines[line][start:start + count]
            offset += count
        return bytes(out)

    def save(self, path):
        with open(path, "w") as handle:
            for line in sorted(self.lines):
                value = int.from_bytes(self.lines[line], "little")
                handle.write(f"{line:010x} {value:0128x}\n")

    @classmethod
    def load(cls, path):
        image = cls()
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                fields = text.split()
                if not fields or fields[0].startswith("#"):
                    continue
                if len(fields) != 2 or len(fields[1]) > 2 * LINE_BYTES:
                    raise ValueError(f"{path}:{number}: expected '<address> <512-bit data>'")
                address = int(fields[0], 16)
                if address % LINE_BYTES:
                    raise ValueError(f"{path}:{number}: address {address:#x} is not line aligned")
                image.lines[address] = bytearray(int(fields[1], 16).to_bytes(LINE_BYTES, "little"))
        return image


# DATA LAYOUTS

def pack_iq(values):
    """Complex integers to bytes, 16-bit I then 16-bit Q, little endian, in array order."""
    flat = np.asarray(values).reshape(-1)
    pairs = np.empty((flat.size, 2), dtype="<i2")
    pairs[:, 0] = np.real(flat)
    pairs[:, 1] = np.imag(flat)
    return pairs.tobytes()


def sample_rows(samples):
    """Samples (W, S, B) to one byte row per data symbol, (subcarrier, antenna) pairs in order."""
    return [pack_iq(samples[:, s, :]) for s in range(samples.shape[1])]


def channel_rows(channel):
    """Channel (W, B, U) to one byte row per layer, (subcarrier, antenna) pairs in order."""
    return [pack_iq(channel[:, :, u]) for u in range(channel.shape[2])]


def llr_bytes(width, symbols, bits_per_symbol):
    return width * symbols * bits_per_symbol


def unpack_llr(data, width, symbols, bits_per_symbol):
    """LLR bytes of one layer in NR order to int8 of shape (S, W, Qm)."""
    return np.frombuffer(data, dtype=np.int8).reshape(symbols, width, bits_per_symbol)


def unpack_fault_map(data, width):
    return np.frombuffer(data, dtype="<u4")[:width]


# PRECODER BLOCKS

PRECODER_HEADER_BYTES = 64


def precoder_block_bytes(antennas, layers):
    return PRECODER_HEADER_BYTES + SAMPLE_BYTES * antennas * layers


def unpack_precoder(data, antennas, layers, rbs):
    """Precoder blocks of a job to the RB headers (N,), the exported weights as (I + jQ) 2^EW of
    shape (N, B, U), and the 60 bytes after each header word, which must be zero."""
    block = precoder_block_bytes(antennas, layers)
    if len(data) != rbs * block:
        raise ValueError(f"{len(data)} precoder bytes for {rbs} blocks of {block}")
    headers = np.zeros(rbs, dtype=np.int64)
    weights = np.zeros((rbs, antennas, layers), dtype=complex)
    padding = []
    for r in range(rbs):
        raw = data[r * block:(r + 1) * block]
        headers[r] = int.from_bytes(raw[0:4], "little")
        exponent = int(np.int8(headers[r] & 0xFF))
        pairs = np.frombuffer(raw[PRECODER_HEADER_BYTES:], dtype="<i2").reshape(antennas, layers, 2)
        weights[r] = (pairs[..., 0] + 1j * pairs[..., 1].astype(float)) * 2.0 ** exponent
        padding.append(bytes(raw[4:PRECODER_HEADER_BYTES]))
    return headers, weights, padding


def encode_n0(value):
    """N0/Es to the NOISE word fields, value = mantissa * 2^exponent with a 16-bit mantissa."""
    if value < 0:
        raise ValueError("N0/Es must not be negative")
    if value == 0:
        return 0, 0
    exponent = int(np.floor(np.log2(value))) - 15
    mantissa = int(round(value / 2.0 ** exponent))
    if mantissa == 1 << 16:
        mantissa >>= 1
        exponent += 1
    if not -128 <= exponent <= 127:
        raise ValueError(f"N0/Es {value} outside the exponent range")
    return mantissa, exponent


def decode_n0(mantissa, exponent):
    return mantissa * 2.0 ** exponent


def unsigned_fixed(value, fraction_bits, width=16):
    code = int(round(value * (1 << fraction_bits)))
    if not 0 <= code < 1 << width:
        raise ValueError(f"{value} does not fit unsigned Q{width - fraction_bits}.{fraction_bits}")
    return code


def descriptor(job):
    """Pack one 256-byte descriptor.

    job holds: antennas, layers, mode, spacing, terms, initializer, precoder,
    job_id, first_rb, rbs, n0_mantissa, n0_exponent, tau, llr_scale, alpha,
    modulations, waveforms, and the byte addresses and strides of the buffers.
    """
    layers = job["layers"]
    cfg = (layers
           | ANTENNA_CODES[job["antennas"]] << 5
           | MODES[job["mode"]] << 8
           | job["spacing"] << 10
           | job["terms"] << 14
           | job["initializer"] << 16
           | int(job["precoder"]) << 17)
    modulation = 0
    for u, name in enumerate(job["modulations"]):
        modulation |= MODULATION_CODES[name] << 4 * u
    waveform = sum(1 << u for u, name in enumerate(job["waveforms"]) if name == "dft-s-ofdm")

    words = {
        WORD_CFG: cfg,
        WORD_JOB_ID: job["job_id"],
        WORD_ALLOC: job["first_rb"] | job["rbs"] << 16,
        WORD_NOISE: job["n0_mantissa"] | (job["n0_exponent"] & 0xFF) << 16,
        WORD_TAU: unsigned_fixed(job["tau"], 16),
        WORD_LLR_SCALE: unsigned_fixed(job["llr_scale"], 12),
        WORD_MOD_LO: modulation & 0xFFFFFFFF,
        WORD_MOD_HI: modulation >> 32,
        WORD_WAVEFORM: waveform,
        WORD_ALPHA: unsigned_fixed(job["alpha"], 14),
        WORD_SMP_STRIDE: job["sample_stride"],
        WORD_CHN_STRIDE: job["channel_stride"],
        WORD_LLR_STRIDE: job["llr_stride"],
    }
    for word, key in ((WORD_SMP_ADDR, "sample_address"), (WORD_CHN_ADDR, "channel_address"),
                      (WORD_LLR_ADDR, "llr_address"), (WORD_FAULT_ADDR, "fault_address"),
                      (WORD_STATUS_ADDR, "status_address"), (WORD_SCRATCH_ADDR, "scratch_address"),
                      (WORD_PRECODER_ADDR, "precoder_address")):
        address = job.get(key, 0)
        words[word] = address & 0xFFFFFFFF
        words[word + 4] = address >> 32 & 0xFF

    data = bytearray(DESCRIPTOR_BYTES)
    for offset, value in words.items():
        if not 0 <= value < 1 << 32:
            raise ValueError(f"descriptor word {offset:#04x} out of range")
        data[offset:offset + 4] = value.to_bytes(4, "little")
    return bytes(data)


def status_code(data):
    """Completion code, detail and ring index of a status record."""
    word = int.from_bytes(data[4:8], "little")
    return word & 0xFF, word >> 8 & 0xFF, word >> 16

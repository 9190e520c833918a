import contextlib
import io
import json
import pathlib
import sys
import tempfile
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import kt_case  # noqa: E402
import kt_check  # noqa: E402
import kt_float  # noqa: E402
import kt_layout  # noqa: E402

SPEC = {
    "name": "precoder_unit",
    "seed": 9,
    "defaults": {"antennas": 16, "layers": 3, "rbs": 3, "snr_db": 20.0, "precoder": True, "check": ["precoder"]},
    "jobs": [
        {},
        {"channel": {"model": "rayleigh", "zero_layer": 1, "zero_first": 18, "zero_last": 19}},
    ],
}


def ideal_blocks(reference, job_index, job):
    """Blocks of a correct design, from the float weights with one exponent per RB."""
    prefix = f"job{job_index}_"
    antennas, layers = job["antennas"], job["layers"]
    channel = reference[prefix + "channel_int"].astype(complex)
    weights, _ = kt_float.precoder(channel, float(reference[prefix + "n0"]))
    blocks = bytearray()
    for r in range(job["rbs"]):
        dead = reference[prefix + "zero_column"][12 * r + 6]
        exponent = int(np.ceil(np.log2(np.max(np.abs(weights[r]))))) - 15
        mantissa = np.round(weights[r] / 2.0 ** exponent)
        pairs = np.stack([mantissa.real, mantissa.imag], axis=-1).astype("<i2")
        header = (exponent & 0xFF) | int(sum(1 << int(u) for u in np.nonzero(dead)[0])) << 16
        blocks += header.to_bytes(4, "little") + bytes(60) + pairs.tobytes()
        assert len(pairs.tobytes()) == 4 * antennas * layers
    return blocks


class PrecoderCheckTest(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.folder = tempfile.TemporaryDirectory()
        cls.root = pathlib.Path(cls.folder.name)
        spec_path = cls.root / "precoder.json"
        spec_path.write_text(json.dumps(SPEC))
        cls.case = cls.root / "case"
        kt_case.write_case(spec_path, cls.case)
        with np.load(cls.case / "reference.npz") as stored:
            cls.reference = {key: stored[key] for key in stored.files}
        cls.spec = json.loads(str(cls.reference["spec"]))
        cls.regions = kt_check.regions_of(cls.reference)

    @classmethod
    def tearDownClass(cls):
        cls.folder.cleanup()

    def fresh(self):
        memory = kt_layout.MemoryImage.load(self.case / "memory.hex")
        for j, job in enumerate(self.spec["jobs"]):
            entries = np.zeros(job["rbs"] * 12, dtype="<u4")
            memory.write(self.regions[f"job{j}_fault"][0], entries.tobytes())
            memory.write(self.regions[f"job{j}_precoder"][0], ideal_blocks(self.reference, j, job))
        return memory

    def check(self, memory, job_index):
        with contextlib.redirect_stdout(io.StringIO()) as out:
            ok = kt_check.check_precoder(job_index, memory, self.reference, self.regions, self.spec["jobs"][job_index])
        return ok, out.getvalue()

    def edit_weights(self, memory, job_index, change):
        job = self.spec["jobs"][job_index]
        address, length = self.regions[f"job{job_index}_precoder"]
        data = bytearray(memory.read(address, length))
        block = kt_layout.precoder_block_bytes(job["antennas"], job["layers"])
        for r in range(job["rbs"]):
            start = r * block + kt_layout.PRECODER_HEADER_BYTES
            pairs = np.frombuffer(bytes(data[start:(r + 1) * block]), dtype="<i2").reshape(job["antennas"], job["layers"], 2)
            data[start:(r + 1) * block] = change(pairs.copy()).astype("<i2").tobytes()
        memory.write(address, bytes(data))

    def test_ideal_blocks_pass(self):
        memory = self.fresh()
        for j in range(len(self.spec["jobs"])):
            ok, text = self.check(memory, j)
            self.assertTrue(ok, text)

    def test_missing_conjugate_fails(self):
        memory = self.fresh()

        def conjugate(pairs):
            pairs[..., 1] = -pairs[..., 1]
            return pairs
        self.edit_weights(memory, 0, conjugate)
        ok, text = self.check(memory, 0)
        self.assertFalse(ok, text)
        self.assertIn("leak", text)

    def test_zero_column_weight_fails(self):
        memory = self.fresh()

        def fill(pairs):
            pairs[:, 1, 0] = 100
            return pairs
        self.edit_weights(memory, 1, fill)
        ok, text = self.check(memory, 1)
        self.assertFalse(ok, text)

    def test_header_flags_fail(self):
        memory = self.fresh()
        address, _ = self.regions["job0_precoder"]
        header = int.from_bytes(memory.read(address, 4), "little")
        for bit in (8, 10, 11, 16):
            edited = memory.read(address, 4)
            memory.write(address, (header | 1 << bit).to_bytes(4, "little"))
            ok, text = self.check(memory, 0)
            self.assertFalse(ok, f"bit {bit}: {text}")
            memory.write(address, edited)


if __name__ == "__main__":
    unittest.main()

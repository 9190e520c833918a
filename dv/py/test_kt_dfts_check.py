import contextlib
import io
import pathlib
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import kt_channels  # noqa: E402
import kt_check  # noqa: E402
import kt_float  # noqa: E402
import kt_layout  # noqa: E402

WIDTH = 24
STATUS = 0x1000
LLR = 0x2000
JOB = {"layers": 1, "waveform": "dft-s-ofdm", "llr_scale": 2.0}


def reference():
    """One DFT-s-OFDM layer with half the allocation at a gain of 0.99 and half at 0.5."""
    mu = np.where(np.arange(WIDTH) < WIDTH // 2, 0.99, 0.5)[:, None]
    rng = np.random.default_rng(3)
    detected = (rng.standard_normal((12, WIDTH)) + 1j * rng.standard_normal((12, WIDTH))) * 0.5
    average, rho_bar = kt_float.dfts_gain(mu)
    llr = kt_float.llr_maxlog(detected, average[0], rho_bar[0], "qpsk")
    return {
        "job0_mu": mu,
        "job0_rho": kt_float.sinr(mu),
        "job0_clip_channel": np.zeros(WIDTH, dtype=bool),
        "job0_zero_column": np.zeros((WIDTH, 1), dtype=bool),
        "job0_llr0": llr,
    }


def memory(sinr_sum, llr_bytes):
    image = kt_layout.MemoryImage()
    record = bytearray(128)
    record[0x40:0x44] = int(sinr_sum).to_bytes(4, "little")
    image.write(STATUS, record)
    image.write(LLR, llr_bytes)
    return image


REGIONS = {"job0_status": (STATUS, 128), "job0_llr0": (LLR, 12 * WIDTH * 2)}


def quiet(function, *args):
    with contextlib.redirect_stdout(io.StringIO()):
        return function(*args)


class DftsCheckTest(unittest.TestCase):
    def setUp(self):
        self.reference = reference()
        self.scaled = self.reference["job0_llr0"].reshape(-1) * JOB["llr_scale"]
        self.llr = np.clip(np.round(self.scaled), -127, 127).astype(np.int8).tobytes()
        _, rho_bar = kt_float.dfts_gain(self.reference["job0_mu"])
        self.rho_bar = float(rho_bar[0])

    def test_averaged_gain_passes(self):
        image = memory(round(16 * self.rho_bar) * WIDTH, self.llr)
        self.assertTrue(quiet(kt_check.check_dfts_gain, 0, image, self.reference, REGIONS, JOB))

    def test_mean_of_sinrs_fails(self):
        mean_rho = float(np.mean(self.reference["job0_rho"]))
        image = memory(round(16 * mean_rho) * WIDTH, self.llr)
        self.assertFalse(quiet(kt_check.check_dfts_gain, 0, image, self.reference, REGIONS, JOB))

    def test_rounded_llrs_pass(self):
        image = memory(0, self.llr)
        self.assertTrue(quiet(kt_check.check_llr_magnitude, 0, image, self.reference, REGIONS, JOB))

    def test_overconfident_llrs_fail(self):
        loud = np.clip(np.round(self.scaled * 17), -127, 127).astype(np.int8).tobytes()
        image = memory(0, loud)
        self.assertFalse(quiet(kt_check.check_llr_magnitude, 0, image, self.reference, REGIONS, JOB))

    def test_fade_weakens_the_tail(self):
        channel = np.ones((8, 2, 1), dtype=complex)
        faded = kt_channels.fade(channel, 4, 20.0)
        np.testing.assert_allclose(faded[:4], 1.0)
        np.testing.assert_allclose(faded[4:], 0.1)


if __name__ == "__main__":
    unittest.main()

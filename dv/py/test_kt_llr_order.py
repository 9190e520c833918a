import pathlib
import sys
import unittest

import numpy as np
from py3gpp.nrSymbolModulate import nrSymbolModulate

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import kt_float  # noqa: E402
import kt_llr_order  # noqa: E402


class LlrOrderTest(unittest.TestCase):
    def test_every_modulation(self):
        rng = np.random.default_rng(1)
        for modulation in kt_float.MODULATION_BITS:
            wrong, total = kt_llr_order.check_modulation(modulation, 2048, rng)
            self.assertEqual(wrong, 0, modulation)
            self.assertEqual(total, 2048 * kt_float.MODULATION_BITS[modulation])

    def test_constellation_matches_py3gpp(self):
        for modulation in kt_float.MODULATION_BITS:
            points, bits = kt_float.constellation(modulation)
            mapped = nrSymbolModulate(bits.reshape(-1).astype(np.int64), modulation)
            self.assertTrue(np.allclose(points, mapped), modulation)

    def test_swapped_bit_order_is_caught(self):
        # Reading the bits of a 16QAM symbol in reverse must show up as wrong signs.
        rng = np.random.default_rng(2)
        bits = rng.integers(0, 2, size=4 * 512)
        mapped = nrSymbolModulate(bits.astype(np.int64), "16qam")
        llr = kt_float.llr_maxlog(mapped, 1.0, 1.0, "16qam")[:, ::-1].reshape(-1)
        self.assertGreater(np.sum(np.sign(llr) != np.where(bits == 0, 1, -1)), 0)


if __name__ == "__main__":
    unittest.main()

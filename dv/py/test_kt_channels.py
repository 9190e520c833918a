import pathlib
import sys
import unittest

import numpy as np
from py3gpp.nrSymbolModulate import nrSymbolModulate

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import kt_channels  # noqa: E402


class ChannelTest(unittest.TestCase):
    def setUp(self):
        self.rng = np.random.default_rng(7)

    def test_rayleigh_power(self):
        channel = kt_channels.rayleigh(self.rng, 288, 64, 8)
        self.assertEqual(channel.shape, (288, 64, 8))
        self.assertAlmostEqual(np.mean(np.abs(channel) ** 2), 1.0, delta=0.02)

    def test_profile_delay_spread(self):
        for spread in (0.001, 0.01, 0.03):
            profile = kt_channels.exponential_profile(spread)
            self.assertAlmostEqual(kt_channels.rms_delay_spread(profile), spread, delta=1e-6 * spread + 1e-9)
            self.assertAlmostEqual(np.sum(profile), 1.0)

    def test_multipath_delay_spread(self):
        # Taps recovered from the full band of the generated channel must show the requested spread.
        for spread in (0.005, 0.03):
            channel = kt_channels.multipath(self.rng, kt_channels.FFT_SIZE, 16, 8, spread)
            taps = np.fft.ifft(channel, axis=0)
            power = np.mean(np.abs(taps) ** 2, axis=(1, 2))
            measured = kt_channels.rms_delay_spread(power)
            self.assertLess(abs(measured / spread - 1), 0.1)
            self.assertAlmostEqual(np.mean(np.abs(channel) ** 2), 1.0, delta=0.05)

    def test_multipath_frequency_correlation(self):
        channel = kt_channels.multipath(self.rng, 288, 64, 8, 0.0)
        self.assertTrue(np.allclose(channel, channel[:1]))
        channel = kt_channels.multipath(self.rng, 288, 64, 8, 0.03)
        neighbour = np.abs(np.mean(channel[1:] * np.conj(channel[:-1]))) / np.mean(np.abs(channel) ** 2)
        self.assertGreater(neighbour, 0.5)
        self.assertLess(neighbour, 0.99)

    def test_condition_number(self):
        for condition in (10.0, 1e3, 1e5):
            channel = kt_channels.ill_conditioned(self.rng, 24, 64, 8, condition)
            measured = kt_channels.gram_condition(channel)
            self.assertTrue(np.allclose(measured, condition, rtol=1e-6))
            self.assertAlmostEqual(np.mean(np.abs(channel) ** 2), 1.0)
        self.assertTrue(np.allclose(kt_channels.gram_condition(kt_channels.ill_conditioned(self.rng, 4, 16, 1, 100.0)), 1))

    def test_power_spread(self):
        channel = kt_channels.near_far(kt_channels.rayleigh(self.rng, 288, 64, 8), 40.0)
        power = kt_channels.layer_power_db(channel)
        self.assertAlmostEqual(power.max() - power.min(), 40.0, delta=0.5)
        self.assertEqual(int(np.argmax(power)), 0)
        self.assertEqual(int(np.argmin(power)), 7)

    def test_step_identical_zero(self):
        first = kt_channels.rayleigh(self.rng, 48, 16, 4)
        second = kt_channels.rayleigh(self.rng, 48, 16, 4)
        stepped = kt_channels.channel_step(first, second, 24)
        self.assertTrue(np.array_equal(stepped[:24], first[:24]))
        self.assertTrue(np.array_equal(stepped[24:], second[24:]))
        same = kt_channels.identical_users(first, 0, 3)
        self.assertTrue(np.array_equal(same[:, :, 3], same[:, :, 0]))
        dead = kt_channels.zero_column(first, 2, 12, 36)
        self.assertTrue(np.all(dead[12:36, :, 2] == 0))
        self.assertTrue(np.all(dead[:12, :, 2] != 0))
        self.assertTrue(np.array_equal(dead[:, :, :2], first[:, :, :2]))

    def test_sizes_checked(self):
        with self.assertRaises(ValueError):
            kt_channels.rayleigh(self.rng, 12, 48, 4)
        with self.assertRaises(ValueError):
            kt_channels.rayleigh(self.rng, 12, 16, 17)


class SignalTest(unittest.TestCase):
    def setUp(self):
        self.rng = np.random.default_rng(8)

    def test_symbols_follow_bits(self):
        modulations = ["qpsk", "16qam", "64qam", "256qam"]
        symbols, bits = kt_channels.random_symbols(self.rng, 24, 12, modulations)
        self.assertEqual(symbols.shape, (24, 12, 4))
        for u, modulation in enumerate(modulations):
            again = nrSymbolModulate(bits[u].astype(np.int64), modulation).reshape(12, 24).T
            self.assertTrue(np.allclose(symbols[:, :, u], again))
            self.assertAlmostEqual(np.mean(np.abs(symbols[:, :, u]) ** 2), 1.0, delta=0.1)

    def test_noise_level(self):
        channel = kt_channels.rayleigh(self.rng, 96, 64, 4)
        symbols = np.zeros((96, 12, 4), dtype=complex)
        samples = kt_channels.receive(self.rng, channel, symbols, kt_channels.noise_power(10.0))
        self.assertAlmostEqual(10 * np.log10(np.mean(np.abs(samples) ** 2)), -10.0, delta=0.1)

    def test_quantization_backoff(self):
        channel = kt_channels.rayleigh(self.rng, 48, 16, 4)
        symbols, _ = kt_channels.random_symbols(self.rng, 48, 12, ["16qam"] * 4)
        samples = kt_channels.receive(self.rng, channel, symbols, 0.01)
        channel_int, samples_int, scale = kt_channels.quantize(channel, samples, 12.0)
        top = max(kt_channels.peak(channel_int), kt_channels.peak(samples_int))
        self.assertEqual(top, round(32768 * 10 ** (-12 / 20)))
        self.assertFalse(kt_channels.clipped(samples_int).any())
        self.assertFalse(kt_channels.clipped(channel_int).any())
        error = channel_int / scale - channel
        self.assertLessEqual(max(np.max(np.abs(error.real)), np.max(np.abs(error.imag))), 0.5 / scale + 1e-12)
        _, hot, _ = kt_channels.quantize(channel, samples, -3.0)
        self.assertTrue(kt_channels.clipped(hot).any())
        self.assertLessEqual(kt_channels.peak(hot), 32768)


if __name__ == "__main__":
    unittest.main()

"""BPSK channel checks."""

import math
import unittest

import numpy as np

import channel


class ChannelTest(unittest.TestCase):

    def test_bit_error_rate_matches_theory(self):
        print("channel: bit error rate at 2 dB against Q(sqrt(2 Es/N0))")
        link = channel.BpskChannel(2.0, seed=1)
        samples = link.transmit_bits(np.zeros(20000, dtype=np.int64))
        observed = float(np.mean(samples < 0))
        expected = 0.5 * math.erfc(math.sqrt(10 ** 0.2))
        self.assertAlmostEqual(observed, expected, delta=0.1 * expected)

    def test_reliability_is_the_weakest_bit_quantized(self):
        link = channel.BpskChannel(5.0, seed=2)
        symbols = np.arange(256)
        samples = link.transmit_bits(symbols)
        weakest = np.abs(2.0 * samples / link.sigma ** 2).min(axis=1)
        expected = np.minimum(np.floor(weakest), 15).astype(int)
        replay = channel.BpskChannel(5.0, seed=2)
        hard, rel = replay.transmit(symbols)
        self.assertEqual(rel, list(expected))
        bits = (samples < 0).astype(int)
        self.assertEqual(hard, [int("".join(map(str, row)), 2) for row in bits])

    def test_quantizer_bounds(self):
        self.assertEqual(list(channel.quantize([0.0, 0.99, 1.0, 14.5, 15.0, 99.0])), [0, 0, 1, 14, 15, 15])

    def test_wrong_symbols_are_less_reliable(self):
        link = channel.BpskChannel(4.5, seed=3)
        sent = np.random.default_rng(4).integers(0, 256, 20000)
        hard, rel = link.transmit(sent)
        hard = np.array(hard)
        rel = np.array(rel)
        wrong = hard != sent
        self.assertTrue(wrong.any())
        self.assertLess(rel[wrong].mean(), rel[~wrong].mean())

    def test_more_signal_gives_more_reliability(self):
        means = [np.mean(channel.BpskChannel(esn0, seed=5).transmit(np.zeros(5000, dtype=np.int64))[1])
                 for esn0 in (3.0, 5.0, 7.0)]
        self.assertLess(means[0], means[1])
        self.assertLess(means[1], means[2])


if __name__ == "__main__":
    unittest.main()

"""BPSK channel with 4-bit symbol reliabilities."""

import numpy as np

# Quantizer: rel = min(15, floor(m)), m the smallest bit |LLR| of the symbol in natural-log units
LLR_STEP = 1.0
REL_MAX = 15
BITS = 8


def quantize(llr_magnitude):
    levels = np.floor(np.asarray(llr_magnitude) / LLR_STEP)
    return np.minimum(levels, REL_MAX).astype(np.int64)


class BpskChannel:
    """AWGN channel at a given Es/N0 per coded bit, noise variance 1/(2 Es/N0)."""

    def __init__(self, esn0_db, seed):
        self.esn0_db = esn0_db
        self.sigma = float(np.sqrt(1.0 / (2.0 * 10.0 ** (esn0_db / 10.0))))
        self.rng = np.random.default_rng(seed)

    def transmit_bits(self, symbols):
        """Received samples of every bit, MSB first, with 0 sent as +1 and 1 as -1."""
        symbols = np.asarray(symbols, dtype=np.int64)
        shifts = np.arange(BITS - 1, -1, -1)
        bits = (symbols[:, None] >> shifts) & 1
        signal = 1.0 - 2.0 * bits
        return signal + self.sigma * self.rng.standard_normal(signal.shape)

    def transmit(self, symbols):
        """Return the hard-decision symbols and their reliabilities."""
        received = self.transmit_bits(symbols)
        shifts = np.arange(BITS - 1, -1, -1)

        # Decide bits and take the weakest LLR of each symbol
        llr = 2.0 * received / self.sigma ** 2
        hard_bits = (llr < 0).astype(np.int64)
        hard = (hard_bits << shifts).sum(axis=1)
        reliability = quantize(np.abs(llr).min(axis=1))
        return [int(value) for value in hard], [int(value) for value in reliability]

"""Codewords and error patterns for the soft engine's vector generators."""

import reedsolo

import gmd_algo as algo

reedsolo.init_tables(prim=algo.PRIM, generator=2, c_exp=8)


def encode(code, data):
    """Systematic codeword in position order, the cyclic part plus its extension for n = 256."""
    if not code.ext:
        word = list(reedsolo.rs_encode_msg(bytearray(data), code.check, fcr=code.first_root))
    else:
        cyclic = list(reedsolo.rs_encode_msg(bytearray(data), code.check - 1, fcr=code.first_root))
        last = reedsolo.gf_pow(2, (code.first_root + code.check - 1) % 255)
        word = cyclic + [reedsolo.gf_poly_eval(bytearray(cyclic), last)]
    if any(algo.syndromes(code, word)):
        raise RuntimeError("encoder gave a word with a nonzero syndrome")
    return word


def codeword(code, rng):
    return encode(code, [rng.randrange(256) for _ in range(code.k)])


def corrupt(word, positions, rng):
    for t in positions:
        word[t] ^= rng.randrange(1, 256)


def least_reliable(code, rel, count):
    """Received positions of the lowest reliability, the least reliable first."""
    order = algo.newton_order(code, rel)
    received = order[:code.n - len(code.held())]
    return list(reversed(received))[:count]

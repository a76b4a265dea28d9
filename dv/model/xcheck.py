"""Independent references from reedsolo and galois."""

import functools

import galois
import reedsolo

import field as gf

reedsolo.init_tables(prim=gf.POLY, generator=2, c_exp=8)


def reedsolo_encode(profile, data):
    """Cyclic codeword from reedsolo; the extended code is built on the cyclic part."""
    nsym = profile.check - 1 if profile.ext else profile.check
    return list(reedsolo.rs_encode_msg(bytearray(data), nsym, fcr=profile.first_root, generator=2))


@functools.lru_cache(maxsize=64)
def _galois_code(check, first_root):
    return galois.ReedSolomon(gf.ORDER, gf.ORDER - check, field=gf.GF, alpha=gf.ALPHA, c=first_root,
                              systematic=True)


def galois_encode(profile, data):
    """Codeword of a cyclic or shortened profile from galois.ReedSolomon."""
    # Encode a short message on the full-length code to get the shortened codeword
    code = _galois_code(profile.check, profile.first_root)
    return [int(value) for value in code.encode(gf.GF(list(data)))]


def reedsolo_decode(profile, word, erased):
    """reedsolo's errors-and-erasures decode of a cyclic or shortened word, None on failure."""
    if profile.ext:
        raise ValueError("reedsolo has no extended codes")
    try:
        message, parity, _ = reedsolo.rs_correct_msg(bytearray(word), profile.check, fcr=profile.first_root,
                                                     generator=2, erase_pos=sorted(erased))
    except reedsolo.ReedSolomonError:
        return None
    corrected = list(message) + list(parity)

    # Reject answers past 2e+s <= d-1. reedsolo 1.7 checks that bound against an
    # errors-only locator minus the erasure count, so it returns some words far outside it.
    errors = sum(1 for position, (old, new) in enumerate(zip(word, corrected))
                 if old != new and position not in erased)
    if 2 * errors + len(erased) > profile.check:
        return None
    return corrected

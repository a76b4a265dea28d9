"""Bounded-distance decoding through reedsolo, independent of the algorithm model."""

import reedsolo

PRIM = 0x11D
EXT_POSITION = 255

reedsolo.init_tables(prim=PRIM, generator=2, c_exp=8)


def reedsolo_decode(word, check, first_root, erased):
    """reedsolo errors-and-erasures result within 2e+s <= d-1, else None."""
    try:
        data, parity, _ = reedsolo.rs_correct_msg(bytearray(word), check, fcr=first_root,
                                                  erase_pos=sorted(erased))
    except reedsolo.ReedSolomonError:
        return None
    corrected = list(data) + list(parity)
    errors = sum(1 for t in range(len(word)) if corrected[t] != word[t] and t not in erased)
    if 2 * errors + len(erased) > check:
        return None
    return corrected


def extended_decode(code, word, erased):
    """Bounded-distance result for n = 256 from reedsolo on the cyclic part, None when none exists.

    A codeword whose extension symbol differs from the received one, or is erased, is a
    codeword of the cyclic code with d-2 roots. One whose extension agrees lies in the coset
    of the code with d-1 roots that a scaled generator of the d-2 roots selects.
    """
    check = code.check
    last_root = reedsolo.gf_pow(2, (code.first_root + check - 1) % 255)
    cyclic_erased = {t for t in erased if t != EXT_POSITION}
    found = []
    cyclic = reedsolo_decode(word[:255], check - 1, code.first_root, cyclic_erased)
    if cyclic is not None:
        found.append(cyclic + [reedsolo.gf_poly_eval(bytearray(cyclic), last_root)])
    if EXT_POSITION not in erased:
        generator = list(reedsolo.rs_generator_poly(check - 1, fcr=code.first_root))
        offset = [0] * (255 - len(generator)) + generator
        value = reedsolo.gf_poly_eval(bytearray(offset), last_root)
        scale = reedsolo.gf_div(word[255], value) if word[255] else 0
        offset = [reedsolo.gf_mul(scale, v) for v in offset]
        shifted = reedsolo_decode([a ^ b for a, b in zip(word[:255], offset)], check, code.first_root,
                                  cyclic_erased)
        if shifted is not None:
            found.append([a ^ b for a, b in zip(shifted, offset)] + [word[255]])
    within = []
    for corrected in found:
        errors = sum(1 for t in range(256) if corrected[t] != word[t] and t not in erased)
        if 2 * errors + len(erased) <= check and corrected not in within:
            within.append(corrected)
    if len(within) > 1:
        raise AssertionError("two codewords within reach of one attempt")
    return within[0] if within else None


def reference_decode(code, word, erased):
    """Bounded-distance result for a cyclic or extended code, None when none exists."""
    if code.ext:
        return extended_decode(code, word, erased)
    return reedsolo_decode(word, code.check, code.first_root, erased)

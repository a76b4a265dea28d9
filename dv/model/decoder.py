"""Hard-decision errors-and-erasures decoder."""

from dataclasses import dataclass

import field as gf
import records
from rscode import EXT_POSITION, location, syndromes


class ModelError(Exception):
    pass


@dataclass
class Outcome:
    result: int
    errors: int = 0
    erasures: int = 0
    word: list = None
    soft: int = 0
    gd: int = 0
    reason: str = ""

    def data(self, profile):
        return None if self.word is None else self.word[:profile.k]

    @property
    def writes_data(self):
        return self.result in (records.RES_OK, records.RES_CORRECTED, records.RES_CORRECTED_SOFT)


@dataclass
class Errata:
    ok: bool
    word: list = None
    errors: int = 0
    reason: str = ""


def threshold_erasures(profile, rel):
    held = set(profile.held_positions())
    erased = set(held)
    for position in range(profile.n):
        if position not in held and rel[position] < profile.erase_thresh:
            erased.add(position)
    return erased


def _bm_step(lam, prev, length, synd, step, erasures):
    """One Berlekamp-Massey step (step is 1-based); returns the new state."""
    delta = 0
    for i, coef in enumerate(lam):
        if coef and step - 1 - i >= 0:
            delta ^= gf.mul(coef, synd[step - 1 - i])
    if delta == 0:
        return lam, [0] + prev, length
    update = gf.poly_add(lam, [0] + gf.poly_scale(prev, delta))
    if 2 * length <= step - 1 + erasures:
        return update, gf.poly_scale(lam, gf.inv(delta)), step + erasures - length
    return update, [0] + prev, length


def errata_decode(profile, word, erased, synd=None):
    """Errors-and-erasures decode with a given erasure set (no early exit)."""
    check = profile.check
    if synd is None:
        synd = syndromes(profile, word)
    ext_erased = bool(profile.ext) and EXT_POSITION in erased
    cyclic_erased = sorted(position for position in erased if position < profile.cyclic_len)
    cyc_s = len(cyclic_erased)
    total_s = len(erased)
    if total_s > check:
        return Errata(False, reason="more erasures than check symbols")

    # Build erasure locator over the cyclic positions
    gamma = [1]
    for position in cyclic_erased:
        gamma = gf.poly_mul(gamma, [1, location(profile, position)])

    # Run BM, leaving the extension's syndrome for the end
    bm_steps = check - 1 if profile.ext else check
    lam, prev, length = gamma[:], gamma[:], cyc_s
    for step in range(cyc_s + 1, bm_steps + 1):
        lam, prev, length = _bm_step(lam, prev, length, synd, step, cyc_s)

    ext_value = 0
    omega_len = check
    if profile.ext:
        last = 0
        for i, coef in enumerate(lam):
            if coef and check - 1 - i >= 0:
                last ^= gf.mul(coef, synd[check - 1 - i])
        if ext_erased or 2 * length - cyc_s <= check - 2:
            # Locator already fixed by the first d-2 syndromes
            ext_value = last
            omega_len = check - 1
        elif check >= cyc_s + 1:
            lam, prev, length = _bm_step(lam, prev, length, synd, check, cyc_s)

    degree = gf.poly_degree(lam)
    if degree != length:
        return Errata(False, reason=f"locator degree {degree} differs from length {length}")
    ext_error = int(ext_value != 0 and not ext_erased)
    errors = length - cyc_s + ext_error
    if 2 * errors + total_s > check:
        return Errata(False, reason=f"2e+s = {2 * errors + total_s} exceeds {check}")

    # Find roots among the valid cyclic positions
    positions = list(range(profile.cyclic_len))
    inverses = [gf.inv(location(profile, position)) for position in positions]
    values = gf.eval_many(lam, inverses)
    roots = [position for position, value in zip(positions, values) if value == 0]
    if len(roots) != length:
        return Errata(False, reason=f"{len(roots)} roots for a locator of degree {length}")

    # Compute errata values by Forney
    omega = gf.poly_mul(synd[:omega_len], lam)[:omega_len]
    derivative = gf.poly_derivative(lam)
    corrected = list(word)
    for position in roots:
        x_loc = location(profile, position)
        x_inv = gf.inv(x_loc)
        denominator = gf.poly_eval(derivative, x_inv)
        if denominator == 0:
            return Errata(False, reason="locator derivative is zero at a root")
        numerator = gf.mul(gf.power(x_loc, (1 - profile.first_root) % gf.ORDER), gf.poly_eval(omega, x_inv))
        value = gf.div(numerator, denominator)
        if value == 0 and position not in erased:
            return Errata(False, reason=f"zero error value at non-erased position {position}")
        corrected[position] ^= value
    if profile.ext:
        corrected[EXT_POSITION] ^= ext_value

    if any(syndromes(profile, corrected)):
        raise ModelError(f"{profile.describe()}: corrected word is not a codeword")
    return Errata(True, word=corrected, errors=errors)


def hard_decode(profile, word, rel):
    """Decode a received word of n symbols (held-back positions as 0) by the hard-path rules."""
    check = profile.check
    erased = threshold_erasures(profile, rel)
    count = len(erased)

    if len(profile.held_positions()) == check:
        return Outcome(records.RES_FAILED, reason="every check symbol held back")

    synd = syndromes(profile, word)
    if not any(synd):
        return Outcome(records.RES_OK, erasures=count, word=list(word), reason="zero syndrome")
    if count >= check:
        return Outcome(records.RES_FAILED, reason=f"{count} erasures with a nonzero syndrome")

    errata = errata_decode(profile, word, erased, synd)
    if not errata.ok:
        return Outcome(records.RES_FAILED, reason=f"{errata.reason}, {count} erasures")
    return Outcome(records.RES_CORRECTED, errors=errata.errors, erasures=count, word=errata.word,
                   reason=f"{errata.errors} errors, {count} erasures")

"""GF(2^8) arithmetic."""

import galois
import numpy as np

POLY = 0x11D
ORDER = 255

GF = galois.GF(2**8, irreducible_poly=POLY, primitive_element=2)
ALPHA = GF.primitive_element

# Build scalar tables from the galois field, since galois scalars are slow in loops
EXP = [int(value) for value in ALPHA ** np.arange(2 * ORDER)]
LOG = [0] * (ORDER + 1)
for _power in range(ORDER):
    LOG[EXP[_power]] = _power


def mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def inv(a):
    if a == 0:
        raise ZeroDivisionError("inverse of zero in GF(2^8)")
    return EXP[(ORDER - LOG[a]) % ORDER]


def div(a, b):
    return mul(a, inv(b))


def alpha_pow(exponent):
    return EXP[exponent % ORDER]


def power(a, exponent):
    if a == 0:
        return 1 if exponent == 0 else 0
    return EXP[(LOG[a] * exponent) % ORDER]


# Polynomials as lists of coefficients, lowest degree first

def poly_mul(p, q):
    out = [0] * (len(p) + len(q) - 1)
    for i, pi in enumerate(p):
        if pi == 0:
            continue
        for j, qj in enumerate(q):
            out[i + j] ^= mul(pi, qj)
    return out


def poly_add(p, q):
    out = [0] * max(len(p), len(q))
    for i, value in enumerate(p):
        out[i] ^= value
    for i, value in enumerate(q):
        out[i] ^= value
    return out


def poly_scale(p, factor):
    return [mul(value, factor) for value in p]


def poly_eval(p, x):
    acc = 0
    for value in reversed(p):
        acc = mul(acc, x) ^ value
    return acc


def poly_degree(p):
    for degree in range(len(p) - 1, -1, -1):
        if p[degree]:
            return degree
    return -1


def poly_derivative(p):
    # Odd-power terms survive in characteristic 2
    return [p[i] if i % 2 == 1 else 0 for i in range(1, len(p))] or [0]


EXP_TABLE = np.array(EXP, dtype=np.int64)
LOG_TABLE = np.array(LOG, dtype=np.int64)


def eval_many(p, points):
    """Evaluate a low-first polynomial at many field points at once."""
    coeffs = np.asarray(p, dtype=np.int64)
    points = np.asarray(list(points), dtype=np.int64)
    out = np.zeros(len(points), dtype=np.int64)
    terms = np.nonzero(coeffs)[0]
    if len(terms) == 0 or len(points) == 0:
        return out.tolist()

    # Sum the terms through the log tables; a zero point keeps only the constant term
    nonzero = points != 0
    exponents = (LOG_TABLE[coeffs[terms]][None, :]
                 + terms[None, :] * LOG_TABLE[points[nonzero]][:, None]) % ORDER
    out[nonzero] = np.bitwise_xor.reduce(EXP_TABLE[exponents], axis=1)
    out[~nonzero] = coeffs[0]
    return out.tolist()


def word_eval_many(word, points):
    """Evaluate a word whose first symbol is the highest-degree coefficient."""
    return eval_many(list(reversed(word)), points)

"""Soft engine algorithm model against reedsolo and galois."""

import os
import random
import sys
import time
import unittest
from concurrent.futures import ProcessPoolExecutor

import galois
import numpy as np
import reedsolo

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gmd_algo as algo  # noqa: E402

GF = galois.GF(2**8, irreducible_poly=algo.PRIM, primitive_element=2)
reedsolo.init_tables(prim=algo.PRIM, generator=2, c_exp=8)

WORDS = int(os.environ.get("BTH_ALGO_WORDS", "2400"))
EXT_WORDS = int(os.environ.get("BTH_ALGO_EXT_WORDS", "600"))
WORKERS = min(4, os.cpu_count() or 1)
BATCH = 50
SEED = 20260311

# Cycle budget of the soft pass by stage, RS(255,223)
BUDGET = {"sort": 80, "erasure decoder": 150, "tail row": 70, "body rows": 8 * 32 + 16, "replay and check": 130}


def say(text):
    print(text, flush=True)


# ---------------------------------------------------------------- reference code

def gf_eval(symbols, point):
    """Word polynomial, first symbol highest, at a field point."""
    return reedsolo.gf_poly_eval(bytearray(symbols), point)


def encode(code, data):
    if not code.ext:
        return list(reedsolo.rs_encode_msg(bytearray(data), code.check, fcr=code.first_root))
    cyclic = list(reedsolo.rs_encode_msg(bytearray(data), code.check - 1, fcr=code.first_root))
    return cyclic + [gf_eval(cyclic, reedsolo.gf_pow(2, (code.first_root + code.check - 1) % 255))]


def reference_syndromes(code, word):
    values = [gf_eval(word[:code.cyclic_len], reedsolo.gf_pow(2, (code.first_root + j) % 255))
              for j in range(code.check)]
    if code.ext:
        values[-1] ^= word[255]
    return values


def reedsolo_decode(word, check, first_root, erased):
    """reedsolo errors-and-erasures result within 2e+s <= d-1, else None."""
    try:
        data, parity, _ = reedsolo.rs_correct_msg(bytearray(word), check, fcr=first_root, erase_pos=sorted(erased))
    except reedsolo.ReedSolomonError:
        return None
    corrected = list(data) + list(parity)
    errors = sum(1 for t in range(len(word)) if corrected[t] != word[t] and t not in erased)
    if 2 * errors + len(erased) > check:
        return None
    return corrected


def extended_decode(code, word, erased):
    """Bounded-distance result for n = 256 through reedsolo on the cyclic part, None when none exists.

    A codeword whose extension differs from the received one, or lies in an erased place, is a
    cyclic codeword with d-2 roots within reach. One whose extension agrees is found in the coset
    of the code with d-1 roots that a scaled generator g0 of the d-2 roots picks out.
    """
    check = code.check
    last_root = reedsolo.gf_pow(2, (code.first_root + check - 1) % 255)
    cyclic_erased = {t for t in erased if t != 255}
    found = []
    cyclic = reedsolo_decode(word[:255], check - 1, code.first_root, cyclic_erased)
    if cyclic is not None:
        found.append(cyclic + [gf_eval(cyclic, last_root)])
    if 255 not in erased:
        generator = list(reedsolo.rs_generator_poly(check - 1, fcr=code.first_root))
        offset = [0] * (255 - len(generator)) + generator
        scale = reedsolo.gf_div(word[255], gf_eval(offset, last_root)) if word[255] else 0
        offset = [reedsolo.gf_mul(scale, value) for value in offset]
        shifted = reedsolo_decode([a ^ b for a, b in zip(word[:255], offset)], check, code.first_root, cyclic_erased)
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


# ---------------------------------------------------------------- random words

def random_code(rng, n=None):
    if n is None:
        n = rng.choice([rng.randint(16, 64), rng.randint(16, 255), 255, rng.randint(200, 255)])
    check = rng.randint(2, min(32, n - 1))
    punct = 0
    if rng.random() < 0.3:
        punct = rng.getrandbits(check)
        if rng.random() < 0.8:
            punct &= rng.getrandbits(check)
    return algo.Code(n, check, rng.randrange(256), punct)


def random_word(rng, code):
    """Codeword, received word and reliabilities for one of several channel shapes."""
    codeword = encode(code, [rng.randrange(256) for _ in range(code.k)])
    word = list(codeword)
    shape = rng.choice(["correlated", "correlated", "uncorrelated", "tail", "clean"])
    rel = [rng.randint(2, 15) for _ in range(code.n)]
    count = 0 if shape == "clean" else rng.randint(0, code.check + 2)
    for t in rng.sample(range(code.n), count):
        word[t] ^= rng.randint(1, 255)
        if shape == "correlated":
            rel[t] = rng.randint(0, 8)
        elif shape == "tail":
            rel[t] = rng.randint(0, 2)
    for t in code.held():
        word[t] = 0
        rel[t] = 0
    return codeword, word, rel


def check_candidates(code, word, rel, result, reference):
    """Compare every attempt with a reference decoder; returns (compared, valid, mismatches)."""
    order = algo.newton_order(code, rel)
    compared = 0
    valid = 0
    mismatches = []
    for candidate in result.candidates:
        erased = set(order[code.n - candidate.erasures:]) if candidate.erasures else set()
        expected = reference(erased)
        compared += 1
        if expected is None:
            if candidate.valid:
                mismatches.append(f"{code.describe()} m={candidate.m}: model found a candidate, reference none")
            continue
        valid += 1
        if not candidate.valid:
            mismatches.append(f"{code.describe()} m={candidate.m}: reference decodes, model says {candidate.reason}")
        elif candidate.word != expected:
            mismatches.append(f"{code.describe()} m={candidate.m}: model and reference candidates differ")
        else:
            changed = {t for t in range(code.n) if expected[t] != word[t] and t not in erased}
            if set(candidate.errors) != changed or any(v == 0 for v in candidate.errors.values()):
                mismatches.append(f"{code.describe()} m={candidate.m}: error positions differ")
            if candidate.degree != len(changed):
                mismatches.append(f"{code.describe()} m={candidate.m}: degree {candidate.degree}, "
                                  f"{len(changed)} errors")
    return compared, valid, mismatches


def reference_decision(code, word, rel, order):
    """Decision built from reedsolo attempts and the rules of the specification."""
    held = len(code.held())
    entries = []
    for m in range(0, algo.last_attempt(code) + 1, 2):
        erasures = code.check - m
        if erasures < held:
            break
        erased = set(order[code.n - erasures:]) if erasures else set()
        corrected = reedsolo_decode(word, code.check, code.first_root, erased)
        if corrected is not None:
            entries.append((algo.generalized_distance(code, corrected, word, rel), m, erasures))
    limit = code.accept_limit()
    accepted = [e for e in entries if code.accept == algo.ACCEPT_ALWAYS or e[0] < limit]
    checked = [e for e in accepted if e[2] < code.check]
    if checked:
        best = min(checked, key=lambda e: (e[0], -e[1]))
        return best[1], best[0]
    fallback = [e for e in accepted if e[2] == code.check]
    return (fallback[0][1], fallback[0][0]) if fallback else None


def sweep_batch(seed, count, extended):
    """Run one batch of random words; returns counters and mismatch texts."""
    rng = random.Random(seed)
    totals = {"words": 0, "attempts": 0, "valid": 0, "steps_max": 0.0, "decisions": 0}
    mismatches = []
    for _ in range(count):
        code = random_code(rng, 256 if extended else None)
        if rng.random() < 0.3:
            code = algo.Code(code.n, code.check, code.first_root, code.punct, rng.choice([0x1FFF, rng.randint(1, 900)]))
        codeword, word, rel = random_word(rng, code)
        result = algo.soft_pass(code, word, rel)
        totals["words"] += 1

        # Bound the pass length
        steps = len(result.tail.script)
        totals["steps_max"] = max(totals["steps_max"], steps / (2 * code.check))
        if steps > 2 * code.check:
            mismatches.append(f"{code.describe()}: {steps} steps exceed 2(d-1)")

        # Compare every attempt
        if extended:
            def reference(erased):
                return extended_decode(code, word, erased)
        else:
            def reference(erased):
                return reedsolo_decode(word, code.check, code.first_root, erased)
        compared, valid, problems = check_candidates(code, word, rel, result, reference)
        totals["attempts"] += compared
        totals["valid"] += valid
        mismatches += problems

        # Candidates are codewords, and the transmitted word is found whenever it lies within reach
        order = algo.newton_order(code, rel)
        for candidate in result.candidates:
            erased = set(order[code.n - candidate.erasures:]) if candidate.erasures else set()
            errors = sum(1 for t in range(code.n) if word[t] != codeword[t] and t not in erased)
            if candidate.valid and any(reference_syndromes(code, candidate.word)):
                mismatches.append(f"{code.describe()} m={candidate.m}: candidate is not a codeword")
            if 2 * errors + candidate.erasures <= code.check and candidate.word != codeword:
                mismatches.append(f"{code.describe()} m={candidate.m}: transmitted codeword within reach not found")

        # Script words round-trip, and body rows agree with the tail row at the tail positions
        for step in result.tail.script:
            word_bits = step.encode()
            if word_bits >> 31 or algo.Step.decode(word_bits) != step:
                mismatches.append(f"{code.describe()}: script word {word_bits:08x} does not round-trip")
            stray = step.kind == algo.SHIFT and (step.a or step.b)
            if step.location != result.start.locations[step.point] or stray:
                mismatches.append(f"{code.describe()}: script word {word_bits:08x} has stray fields")
        for checkpoint in result.tail.checkpoints:
            lanes = result.tail.values[checkpoint.m][algo.TAIL_LAMBDA][:code.check]
            body = result.body[checkpoint.m][algo.BODY_LAMBDA][result.start.tail]
            if not np.array_equal(lanes, body):
                mismatches.append(f"{code.describe()} m={checkpoint.m}: body and tail rows disagree")

        # Replay to the chosen checkpoint gives the tail row values seen in the pass
        chosen = result.decision.candidate
        if chosen is not None:
            checkpoint = result.tail.checkpoints[chosen.m // 2]
            replayed = algo.replay_tail(result.start, result.tail.script, checkpoint)
            if any(not np.array_equal(a, b) for a, b in zip(replayed, result.tail.values[chosen.m])):
                mismatches.append(f"{code.describe()}: replay differs from the tail row at m={chosen.m}")

        # Decision against the specification's rules
        if not extended:
            expected = reference_decision(code, word, rel, order)
            got = None if chosen is None else (chosen.m, chosen.gd)
            totals["decisions"] += 1
            if expected != got:
                mismatches.append(f"{code.describe()}: decision {got}, expected {expected}")
    return totals, mismatches


def run_sweep(name, words, extended, seed):
    count = (words + BATCH - 1) // BATCH
    batches = [(seed + index, min(BATCH, words - index * BATCH), extended) for index in range(count)]
    totals = {"words": 0, "attempts": 0, "valid": 0, "steps_max": 0.0, "decisions": 0}
    mismatches = []
    start = time.monotonic()
    with ProcessPoolExecutor(max_workers=WORKERS) as pool:
        for batch_totals, problems in pool.map(sweep_batch, *zip(*batches)):
            for key in ("words", "attempts", "valid", "decisions"):
                totals[key] += batch_totals[key]
            totals["steps_max"] = max(totals["steps_max"], batch_totals["steps_max"])
            mismatches += problems
            say(f"  {name}: {totals['words']} of {words} words, {totals['attempts']} attempts, "
                f"{len(mismatches)} mismatches ({time.monotonic() - start:.0f} s)")
    return totals, mismatches


# ---------------------------------------------------------------- tests

class FieldTest(unittest.TestCase):

    def test_tables_match_galois(self):
        say("field: products and inverses against galois")
        a = np.repeat(np.arange(256), 256)
        b = np.tile(np.arange(256), 256)
        expected = (GF(a) * GF(b)).astype(np.int64)
        self.assertTrue(np.array_equal(algo.vmul(a, b), expected))
        for value in range(1, 256):
            self.assertEqual(algo.inv(value), int(GF(1) / GF(value)))

    def test_partial_products(self):
        say("field: partial products of (1 + alpha^m)")
        alpha = GF.primitive_element
        product = GF(1)
        for index in range(255):
            if index:
                product *= GF(1) + alpha**index
            self.assertEqual(algo.PARTIAL[index], int(product))
            self.assertEqual(algo.mul(algo.PARTIAL[index], algo.PARTIAL_INV[index]), 1)


class MultiplierTest(unittest.TestCase):
    """The closed form gives the code's generalized RS form, and v_t w_t F'(z_t) = 1."""

    def codes(self):
        rng = random.Random(SEED)
        codes = [algo.Code(255, 32, 0), algo.Code(256, 32, 7), algo.Code(16, 2, 255), algo.Code(256, 2, 0)]
        codes += [random_code(rng) for _ in range(40)] + [random_code(rng, 256) for _ in range(8)]
        return codes

    def test_generalized_form(self):
        say("multipliers: codewords are v_t C(z_t) with deg C < k")
        rng = random.Random(SEED + 1)
        for code in self.codes():
            codeword = encode(code, [rng.randrange(256) for _ in range(code.k)])
            points = [code.location(t) for t in range(code.n)]
            scaled = [algo.div(codeword[t], algo.column_multiplier(code, t)) for t in range(code.n)]
            basis = rng.sample(range(code.n), code.k)
            poly = galois.lagrange_poly(GF([points[t] for t in basis]), GF([scaled[t] for t in basis]))
            self.assertLess(poly.degree, code.k)
            self.assertEqual([int(v) for v in poly(GF(points))], scaled, code.describe())

    def test_dual_identity(self):
        say("multipliers: v_t w_t F'(z_t) = 1")
        for code in self.codes():
            points = GF([code.location(t) for t in range(code.n)])
            for t in range(code.n):
                others = np.delete(points, t)
                derivative = int(np.prod(points[t] - others))
                product = algo.mul(algo.column_multiplier(code, t), derivative)
                self.assertEqual(algo.div(product, code.value_scale(t)), 1, f"{code.describe()} position {t}")


class ErasureDecoderTest(unittest.TestCase):
    """sigma_j = (y_j - c_j) / (v_j H(tau_j)) with c the codeword that agrees with y on the head."""

    def test_sigma_from_definition(self):
        say("erasure decoder: time-domain syndromes against interpolation over the head")
        rng = random.Random(SEED + 2)
        for index in range(60):
            code = random_code(rng, 256 if index % 5 == 0 else None)
            _, word, rel = random_word(rng, code)
            tail = algo.tail_positions(code, rel)
            head = [t for t in range(code.n) if t not in set(tail)]
            start = algo.erasure_decoder(code, algo.syndromes(code, word), tail)

            # Interpolate the head, divided by its multipliers
            head_points = GF([code.location(t) for t in head])
            head_values = GF([algo.div(word[t], algo.column_multiplier(code, t)) for t in head])
            poly = galois.lagrange_poly(head_points, head_values)
            for lane, t in enumerate(tail):
                point = GF(code.location(t))
                reencoded = algo.mul(int(poly(point)), algo.column_multiplier(code, t))
                head_product = int(np.prod(point - head_points))
                expected = algo.div(word[t] ^ reencoded, algo.mul(algo.column_multiplier(code, t), head_product))
                self.assertEqual(int(start.sigma[lane]), expected, f"{code.describe()} lane {lane}")
                if t in code.held():
                    self.assertEqual(algo.held_values(code, start)[t], reencoded)
            self.assertTrue(np.all(start.sigma[code.check:] == 0))


class AttemptTest(unittest.TestCase):

    def test_random_words_against_reedsolo(self):
        say(f"attempts: {WORDS} random words, n 16..255, every attempt against reedsolo")
        totals, mismatches = run_sweep("reedsolo", WORDS, False, SEED + 100)
        say(f"attempts: {totals['attempts']} attempts of {totals['words']} words agree with reedsolo "
            f"({totals['valid']} with a candidate), {totals['decisions']} decisions checked, "
            f"longest pass {totals['steps_max']:.2f} x 2(d-1) steps")
        self.assertEqual(mismatches, [], "\n".join(mismatches[:20]))
        self.assertGreater(totals["valid"], totals["words"])

    def test_extended_words(self):
        say(f"attempts: {EXT_WORDS} random words of n = 256")
        totals, mismatches = run_sweep("extended", EXT_WORDS, True, SEED + 5000)
        say(f"attempts: {totals['attempts']} attempts of {totals['words']} extended words agree "
            f"({totals['valid']} with a candidate), longest pass {totals['steps_max']:.2f} x 2(d-1) steps")
        self.assertEqual(mismatches, [], "\n".join(mismatches[:20]))


class SpecialCaseTest(unittest.TestCase):

    def run_word(self, code, word, rel):
        result = algo.soft_pass(code, word, rel)
        if code.ext:
            def reference(erased):
                return extended_decode(code, word, erased)
        else:
            def reference(erased):
                return reedsolo_decode(word, code.check, code.first_root, erased)
        _, _, mismatches = check_candidates(code, word, rel, result, reference)
        self.assertEqual(mismatches, [], "\n".join(mismatches))
        self.assertLessEqual(len(result.tail.script), 2 * code.check)
        return result

    def test_extension_example(self):
        say("special: the RS(256,254) example of the specification")
        code = algo.Code(256, 2, 0)
        codeword = encode(code, [0x10, 0x20, 0x30, 0x40] + [0] * 250)
        self.assertEqual(codeword[254], 0x40)
        self.assertEqual(codeword[255], 0x42)
        word = list(codeword)
        word[2] ^= 0x5A
        self.assertEqual(algo.syndromes(code, word), [0x5A, 0x4C])
        word = list(codeword)
        word[255] ^= 0x33
        self.assertEqual(algo.syndromes(code, word), [0x00, 0x33])

    def test_puncture_example(self):
        say("special: the RS(20,16) puncture example of the specification")
        code = algo.Code(20, 4, 1, 0x8)
        codeword = encode(code, list(range(1, 17)))
        self.assertEqual(codeword[16:], [0x77, 0x5A, 0x23, 0x76])
        word = list(codeword)
        word[5] ^= 0x07
        word[19] = 0
        rel = [15] * 20
        rel[5], rel[9], rel[12], rel[19] = 2, 2, 7, 0
        self.assertEqual(algo.syndromes(code, word), [0x0F, 0x3E, 0x5A, 0xF8])
        self.assertEqual(algo.tail_positions(code, rel), [12, 5, 9, 19])
        result = self.run_word(code, word, rel)
        self.assertEqual([c.m for c in result.candidates], [0, 2])
        chosen = result.decision.candidate
        self.assertEqual((chosen.m, chosen.erasures, len(chosen.errors), chosen.gd), (2, 2, 1, 53))
        self.assertEqual(chosen.word[:16], list(range(1, 17)))

    def test_ties_at_tail_boundary(self):
        say("special: equal reliabilities across the tail boundary")
        rng = random.Random(SEED + 3)
        for _ in range(40):
            code = random_code(rng)
            codeword, word, _ = random_word(rng, code)
            rel = [rng.choice([3, 3, 3, 9]) for _ in range(code.n)]
            for t in code.held():
                rel[t] = 0
            order = sorted((t for t in range(code.n) if t not in code.held()), key=lambda t: (-rel[t], t))
            self.assertEqual(algo.newton_order(code, rel), order + code.held())
            boundary = order[code.k - 1:code.k + 1]
            if len(boundary) == 2 and rel[boundary[0]] == rel[boundary[1]]:
                self.assertLess(boundary[0], boundary[1])
            self.run_word(code, word, rel)

    def test_extension_in_tail(self):
        say("special: n = 256 with the extension symbol in the tail")
        rng = random.Random(SEED + 4)
        for index in range(30):
            code = algo.Code(256, rng.randint(2, 32), rng.randrange(256))
            codeword, word, rel = random_word(rng, code)
            rel[255] = 0
            if index % 2:
                word[255] ^= rng.randint(1, 255)
            result = self.run_word(code, word, rel)
            self.assertIn(255, result.start.tail)
            self.assertEqual(result.start.locations[result.start.tail.index(255)], 0)

    def test_zero_discrepancy_runs(self):
        say("special: error-free words and errors only in the head")
        rng = random.Random(SEED + 5)
        for index in range(40):
            code = random_code(rng, 256 if index % 4 == 0 else None)
            codeword = encode(code, [rng.randrange(256) for _ in range(code.k)])
            word = list(codeword)
            rel = [rng.randint(5, 15) for _ in range(code.n)]
            for t in code.held():
                word[t] = 0
                rel[t] = 0
            if index % 2 == 0:
                result = self.run_word(code, word, rel)
                if not code.held():
                    self.assertEqual(result.tail.script, [])
                self.assertTrue(all(c.valid and c.word == codeword for c in result.candidates))
                continue
            tail = set(algo.tail_positions(code, rel))
            head = [t for t in range(code.n) if t not in tail]
            for t in rng.sample(head, rng.randint(1, max(1, (code.check - len(code.held())) // 2))):
                word[t] ^= rng.randint(1, 255)
            self.run_word(code, word, rel)

    def test_full_erasure_without_errors(self):
        say("special: d-1 symbols wrong in the tail only")
        rng = random.Random(SEED + 6)
        for index in range(30):
            code = random_code(rng, 256 if index % 3 == 0 else None)
            codeword, _, _ = random_word(rng, code)
            word = list(codeword)
            rel = [rng.randint(6, 15) for _ in range(code.n)]
            for t in code.held():
                rel[t] = 0
            for t in algo.tail_positions(code, rel):
                word[t] = 0 if t in code.held() else word[t] ^ rng.randint(1, 255)
                rel[t] = min(rel[t], 5) if t not in code.held() else 0
            result = self.run_word(code, word, rel)
            self.assertTrue(result.candidates[0].valid)
            self.assertEqual(result.candidates[0].word, codeword)

    def test_odd_check_sixteen_errors(self):
        say("special: RS(255,224) with 16 errors, one at the least reliable symbol")
        rng = random.Random(SEED + 7)
        code = algo.Code(255, 31, 0)
        for _ in range(10):
            codeword = encode(code, [rng.randrange(256) for _ in range(code.k)])
            word = list(codeword)
            rel = [15] * code.n
            errors = rng.sample(range(code.n), 16)
            for t in errors:
                word[t] ^= rng.randint(1, 255)
                rel[t] = rng.randint(2, 6)
            rel[errors[0]] = 0
            result = self.run_word(code, word, rel)
            self.assertEqual(algo.tail_positions(code, rel)[-1], errors[0])
            by_m = {c.m: c for c in result.candidates}
            self.assertTrue(by_m[30].valid)
            self.assertEqual(by_m[30].word, codeword)
            self.assertEqual(len(by_m[30].errors), 15)
            self.assertEqual(result.decision.candidate.word, codeword)

    def test_every_check_symbol_held(self):
        say("special: every check symbol held back")
        rng = random.Random(SEED + 8)
        for _ in range(10):
            check = rng.randint(2, 32)
            code = algo.Code(rng.randint(check + 1, 255), check, rng.randrange(256), (1 << check) - 1)
            codeword, word, rel = random_word(rng, code)
            result = self.run_word(code, word, rel)
            self.assertEqual([c.m for c in result.candidates], [0])
            self.assertEqual(result.tail.script, [])


class ScheduleTest(unittest.TestCase):

    def worst_words(self, rng, code):
        """The 32 least reliable all wrong, 16 random errors, too many errors, and half the tail wrong."""
        words = []
        for shape in ["tail all wrong", "16 errors", "20 errors", "tail half wrong"]:
            for _ in range(8):
                codeword = encode(code, [rng.randrange(256) for _ in range(code.k)])
                word = list(codeword)
                rel = [rng.randint(12, 15) for _ in range(code.n)]
                for t in rng.sample(range(code.n), 40):
                    rel[t] = rng.randint(0, 6)
                if shape.startswith("tail"):
                    wrong = algo.tail_positions(code, rel)
                    if shape == "tail half wrong":
                        wrong = rng.sample(wrong, 16)
                else:
                    wrong = rng.sample(range(code.n), int(shape.split()[0]))
                for t in wrong:
                    word[t] ^= rng.randint(1, 255)
                words.append((shape, word, rel))
        return words

    def test_rs255_223_budget(self):
        say("schedule: RS(255,223) cycles per stage against the plan")
        rng = random.Random(SEED + 9)
        code = algo.Code(255, 32, 0, accept=algo.ACCEPT_ALWAYS)
        worst = {}
        steps = 0
        for shape, word, rel in self.worst_words(rng, code):
            result = algo.soft_pass(code, word, rel)
            steps = max(steps, len(result.tail.script))
            for stage, cycles in result.cycles.items():
                worst[stage] = max(worst.get(stage, 0), cycles)
        say(f"schedule: longest script {steps} steps")
        for stage, cycles in worst.items():
            budget = BUDGET.get(stage)
            say(f"  {stage:18s} {cycles:4d} cycles" + (f", budget {budget}" if budget else ""))
            if budget:
                self.assertLessEqual(cycles, budget, stage)
        self.assertLessEqual(steps, 64)


if __name__ == "__main__":
    unittest.main(verbosity=2)

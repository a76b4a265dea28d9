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
from reference import reedsolo_decode, reference_decode  # noqa: E402

GF = galois.GF(2**8, irreducible_poly=algo.PRIM, primitive_element=2)
reedsolo.init_tables(prim=algo.PRIM, generator=2, c_exp=8)

WORDS = int(os.environ.get("BTH_ALGO_WORDS", "2400"))
EXT_WORDS = int(os.environ.get("BTH_ALGO_EXT_WORDS", "600"))
RESUME_WORDS = max(WORDS // 4, 1)
EXT_RESUME_WORDS = max(EXT_WORDS // 4, 1)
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
    for t in rng.sample(range(code.n), min(count, code.n)):
        word[t] ^= rng.randint(1, 255)
        if shape == "correlated":
            rel[t] = rng.randint(0, 8)
        elif shape == "tail":
            rel[t] = rng.randint(0, 2)
    for t in code.held():
        word[t] = 0
        rel[t] = 0
    return codeword, word, rel


def check_candidates(code, word, rel, result, reference, order=None):
    """Compare every attempt with a reference decoder; returns (compared, valid, mismatches)."""
    if order is None:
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
        def reference(erased):
            return reference_decode(code, word, erased)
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


# ---------------------------------------------------------------- resumes

def punctured_code(rng, extended):
    """Random code with one of several puncture patterns and acceptance limits."""
    code = random_code(rng, 256 if extended else None)
    check = code.check
    pattern = rng.choice(["random", "last", "first", "all", "one", "every other"])
    if pattern == "random":
        punct = rng.getrandbits(check) | (1 << rng.randrange(check))
    elif pattern == "last":
        held = rng.randint(1, check)
        punct = ((1 << held) - 1) << (check - held)
    elif pattern == "first":
        punct = (1 << rng.randint(1, check)) - 1
    elif pattern == "all":
        punct = (1 << check) - 1
    elif pattern == "one":
        punct = 1 << rng.randrange(check)
    else:
        punct = sum(1 << i for i in range(rng.randint(0, 1), check, 2)) or 1
    accept = rng.choice([algo.ACCEPT_FORNEY, algo.ACCEPT_FORNEY, algo.ACCEPT_ALWAYS, rng.randint(1, 900)])
    return algo.Code(code.n, check, code.first_root, punct, accept)


def resume_order(code, order, held, arrived, rel):
    """Newton order of a resume, built from the old order of every position."""
    received = [t for t in order if t not in set(held)]
    still = [t for t in held if t not in set(arrived)]
    return received + sorted(arrived, key=lambda t: (-rel[t], t)) + still


def same_candidate(a, b):
    fields = ("m", "erasures", "valid", "degree", "errors", "erased_values", "word", "gd")
    return all(getattr(a, name) == getattr(b, name) for name in fields)


def compare_resume(code, result, fresh, parked):
    """Resumed pass against a fresh pass of the combined word in the same order."""
    problems = []
    name = f"{code.describe()} resume of {len(parked.held) - len(result.code.held())}"
    if result.start.tail != fresh.start.tail:
        problems.append(f"{name}: tail order differs")
    for field_name in ("locations", "sigma", "derivative"):
        if not np.array_equal(getattr(result.start, field_name), getattr(fresh.start, field_name)):
            problems.append(f"{name}: starting {field_name} differs")
    if result.parked.script != fresh.tail.script or result.parked.checkpoints != fresh.tail.checkpoints:
        problems.append(f"{name}: script or checkpoints differ from a fresh pass")
    state, expected = result.tail.state, fresh.tail.state
    if (state.low, state.order, state.high_point) != (expected.low, expected.order, expected.high_point):
        problems.append(f"{name}: tail row control differs")
    for which in (algo.SET_A, algo.SET_B):
        for index in range(4):
            if not np.array_equal(state.lanes.sets[which][index], expected.lanes.sets[which][index]):
                problems.append(f"{name}: tail row value {index} of set {which} differs")

    # New attempts bit for bit, old attempts by validity and distance
    new = {c.m for c in result.tail.checkpoints}
    for candidate, reference in zip(result.candidates, fresh.candidates):
        if candidate.m in new:
            if not same_candidate(candidate, reference):
                problems.append(f"{name} m={candidate.m}: new attempt differs from a fresh pass")
            if any(not np.array_equal(a, b) for a, b in zip(result.body[candidate.m], fresh.body[candidate.m])):
                problems.append(f"{name} m={candidate.m}: body values differ from a fresh pass")
        elif (candidate.valid, candidate.gd if candidate.valid else 0) != \
                (reference.valid, reference.gd if reference.valid else 0):
            problems.append(f"{name} m={candidate.m}: old attempt scores {candidate.gd}, fresh {reference.gd}")
    if len(result.candidates) != len(fresh.candidates):
        problems.append(f"{name}: {len(result.candidates)} attempts, fresh pass {len(fresh.candidates)}")

    chosen, reference = result.decision.candidate, fresh.decision.candidate
    if (chosen is None) != (reference is None) or (chosen is not None and not same_candidate(chosen, reference)):
        got = None if chosen is None else (chosen.m, chosen.gd)
        want = None if reference is None else (reference.m, reference.gd)
        problems.append(f"{name}: decision {got}, fresh pass {want}")
    return problems


def literal_decision(code, result, parked):
    """Decision when only the new attempts and the d-1 attempt are scored again."""
    old = {c.m for c in parked.checkpoints}
    kept = [c if c.m not in old or c.m == 0 else algo.Candidate(c.m, c.erasures, False) for c in result.candidates]
    chosen = algo.decide(code, kept).candidate
    return None if chosen is None else (chosen.m, chosen.gd)


def resume_totals():
    counters = ["words", "parked", "resumes", "attempts", "old wins", "old body replays", "literal differs",
                "parked resumes", "parked old wins", "parked body replays", "extra_max"]
    totals = dict.fromkeys(counters, 0)
    totals["extra_by_lanes"] = {}
    return totals


def resume_batch(seed, count, extended):
    """Park random words and resume them in random batches until nothing is held back."""
    rng = random.Random(seed)
    totals = resume_totals()
    mismatches = []
    for _ in range(count):
        code = punctured_code(rng, extended)
        codeword, word, rel = random_word(rng, code)
        result = algo.soft_pass(code, word, rel)
        totals["words"] += 1
        genuine = algo.parks(code, result)
        totals["parked"] += genuine
        parked = algo.park(code, word, rel, result)
        order = algo.newton_order(code, rel)
        while parked.held:
            held = parked.held
            size = rng.choice([1, len(held), rng.randint(1, len(held))])
            arrived = sorted(rng.sample(held, size))
            mask = sum(1 << (t - code.k) for t in arrived)
            symbols = [codeword[t] ^ (rng.randint(1, 255) if rng.random() < 0.3 else 0) for t in arrived]
            rels = [rng.choice([rng.randint(0, 15), 7, 15]) for _ in arrived]
            resumed = algo.resume(parked, symbols, rels, mask)
            totals["resumes"] += 1

            # Fresh pass of the combined word in the order a resume defines
            combined, combined_rel = list(parked.word), list(parked.rel)
            for t, symbol, reliability in zip(arrived, symbols, rels):
                combined[t], combined_rel[t] = symbol, reliability
            order = resume_order(code, order, held, arrived, combined_rel)
            fresh = algo.soft_pass_ordered(resumed.code, combined, combined_rel, order)
            mismatches += compare_resume(code, resumed, fresh, parked)
            if resumed.parked.word != combined or resumed.parked.rel != combined_rel:
                mismatches.append(f"{code.describe()}: parked word differs from the combined word")

            # Attempts and decision against reedsolo in the same order
            if not extended:
                def reference(erased):
                    return reedsolo_decode(combined, code.check, code.first_root, erased)
                compared, _, problems = check_candidates(resumed.code, combined, combined_rel, fresh, reference,
                                                         order)
                totals["attempts"] += compared
                mismatches += problems
                chosen = resumed.decision.candidate
                got = None if chosen is None else (chosen.m, chosen.gd)
                expected = reference_decision(resumed.code, combined, combined_rel, order)
                if got != expected:
                    mismatches.append(f"{code.describe()}: resumed decision {got}, reedsolo {expected}")

            # Step counts and coverage of the old-attempt paths
            extra = len(resumed.tail.script)
            lanes = algo.last_attempt(resumed.code) - algo.last_attempt(parked.code)
            totals["extra_max"] = max(totals["extra_max"], extra)
            totals["extra_by_lanes"][lanes] = max(totals["extra_by_lanes"].get(lanes, 0), extra)
            before = algo.last_attempt(parked.code)
            if extra > before + 2 * lanes:
                mismatches.append(f"{code.describe()}: {extra} extra steps for {lanes} lanes after {before}")
            if len(resumed.parked.script) > 2 * code.check:
                mismatches.append(f"{code.describe()}: {len(resumed.parked.script)} steps exceed 2(d-1)")
            chosen = resumed.decision.candidate
            if chosen is not None and 0 < chosen.m <= algo.last_attempt(parked.code):
                totals["old wins"] += 1
            totals["old body replays"] += resumed.old_body_replay
            got = None if chosen is None else (chosen.m, chosen.gd)
            if genuine:
                totals["parked resumes"] += 1
                totals["parked old wins"] += chosen is not None and 0 < chosen.m <= algo.last_attempt(parked.code)
                totals["parked body replays"] += resumed.old_body_replay
                totals["literal differs"] += literal_decision(resumed.code, resumed, parked) != got
            genuine = genuine and not resumed.decision.accepted
            parked = resumed.parked
    return totals, mismatches


def run_resume_sweep(name, words, extended, seed):
    count = (words + BATCH - 1) // BATCH
    batches = [(seed + index, min(BATCH, words - index * BATCH), extended) for index in range(count)]
    totals = resume_totals()
    mismatches = []
    start = time.monotonic()
    with ProcessPoolExecutor(max_workers=WORKERS) as pool:
        for batch_totals, problems in pool.map(resume_batch, *zip(*batches)):
            for key, value in batch_totals.items():
                if key == "extra_max":
                    totals[key] = max(totals[key], value)
                elif key == "extra_by_lanes":
                    for lanes, steps in value.items():
                        totals[key][lanes] = max(totals[key].get(lanes, 0), steps)
                else:
                    totals[key] += value
            mismatches += problems
            say(f"  {name}: {totals['words']} of {words} words, {totals['resumes']} resumes, "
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
        def reference(erased):
            return reference_decode(code, word, erased)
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


class ResumeTest(unittest.TestCase):

    def test_random_resumes(self):
        say(f"resume: {RESUME_WORDS} punctured words, n 16..255, resumed in batches against fresh passes")
        totals, mismatches = run_resume_sweep("resume", RESUME_WORDS, False, SEED + 200)
        self.report(totals)
        self.assertEqual(mismatches, [], "\n".join(mismatches[:20]))
        self.assertGreater(totals["resumes"], totals["words"])

    def test_extended_resumes(self):
        say(f"resume: {EXT_RESUME_WORDS} punctured words of n = 256")
        totals, mismatches = run_resume_sweep("extended resume", EXT_RESUME_WORDS, True, SEED + 6000)
        self.report(totals)
        self.assertEqual(mismatches, [], "\n".join(mismatches[:20]))

    def report(self, totals):
        say(f"resume: {totals['resumes']} resumes of {totals['words']} words ({totals['parked']} failed their "
            f"first pass), {totals['attempts']} attempts against reedsolo")
        say(f"resume: old attempt chosen {totals['old wins']} times, {totals['old body replays']} of them with a "
            f"body replay")
        say(f"resume: {totals['parked resumes']} resumes of failed passes, old attempt chosen "
            f"{totals['parked old wins']} times, {totals['parked body replays']} of them with a body replay, "
            f"{totals['literal differs']} decisions would differ without scoring old attempts again")
        lanes = ", ".join(f"{k} lanes {v}" for k, v in sorted(totals["extra_by_lanes"].items()))
        say(f"resume: most extra steps {totals['extra_max']}, by lanes added: {lanes}")

    def resume_against_fresh(self, code, codeword, word, rel, arrived, symbols, rels, parked=None, order=None):
        if parked is None:
            parked = algo.park(code, word, rel, algo.soft_pass(code, word, rel))
            order = algo.newton_order(code, rel)
        mask = sum(1 << (t - code.k) for t in arrived)
        resumed = algo.resume(parked, symbols, rels, mask)
        combined, combined_rel = list(parked.word), list(parked.rel)
        for t, symbol, reliability in zip(arrived, symbols, rels):
            combined[t], combined_rel[t] = symbol, reliability
        order = resume_order(code, order, parked.held, arrived, combined_rel)
        fresh = algo.soft_pass_ordered(resumed.code, combined, combined_rel, order)
        problems = compare_resume(code, resumed, fresh, parked)
        self.assertEqual(problems, [], "\n".join(problems))
        return resumed, fresh, order

    def test_puncture_example(self):
        say("resume: the RS(20,16) puncture example with position 19 resumed")
        code = algo.Code(20, 4, 1, 0x8)
        codeword = encode(code, list(range(1, 17)))
        word = list(codeword)
        word[5] ^= 0x07
        word[19] = 0
        rel = [15] * 20
        rel[5], rel[9], rel[12], rel[19] = 2, 2, 7, 0
        resumed, fresh, order = self.resume_against_fresh(code, codeword, word, rel, [19], [0x76], [9])
        self.assertEqual(resumed.start.tail, [12, 5, 9, 19])
        self.assertEqual([c.m for c in resumed.candidates], [0, 2, 4])
        chosen = resumed.decision.candidate
        self.assertEqual(reference_decision(resumed.code, resumed.parked.word, resumed.parked.rel, order),
                         (chosen.m, chosen.gd))
        self.assertEqual(chosen.word, codeword)

    def test_mask_checks(self):
        say("resume: masks that name no held-back position are refused")
        code = algo.Code(40, 8, 0, 0b10110000)
        rng = random.Random(SEED + 10)
        codeword, word, rel = random_word(rng, code)
        parked = algo.park(code, word, rel, algo.soft_pass(code, word, rel))
        for mask in (0, 0b1, 0b10010000 | 0b1, 1 << 8):
            with self.assertRaises(ValueError):
                algo.resume(parked, [0] * bin(mask).count("1"), [0] * bin(mask).count("1"), mask)
        resumed = algo.resume(parked, [codeword[36]], [9], 0b10000)
        with self.assertRaises(ValueError):
            algo.resume(resumed.parked, [codeword[36]], [9], 0b10000)

    def test_order_of_arrived_symbols(self):
        say("resume: new symbols sorted by reliability, still held-back ones last")
        code = algo.Code(60, 10, 3, 0b1101101000)
        rng = random.Random(SEED + 11)
        codeword, word, rel = random_word(rng, code)
        parked = algo.park(code, word, rel, algo.soft_pass(code, word, rel))
        self.assertEqual(parked.start.tail[-5:], [53, 55, 56, 58, 59])
        arrived = [53, 56, 59]
        resumed, _, _ = self.resume_against_fresh(code, codeword, word, rel, arrived,
                                                  [codeword[t] for t in arrived], [4, 11, 11])
        self.assertEqual(resumed.start.tail[-5:], [56, 59, 53, 55, 58])
        self.assertEqual(resumed.code.held(), [55, 58])

    def test_parked_old_attempt_accepted(self):
        say("resume: one symbol brings a rejected old attempt under the limit")
        rng = random.Random(SEED + 14)
        for _ in range(50):
            code = algo.Code(40, 7, rng.randrange(256), 1 << 3)
            codeword = encode(code, [rng.randrange(256) for _ in range(code.k)])
            word = list(codeword)
            rel = [rng.randint(12, 15) for _ in range(code.n)]
            for t in rng.sample(range(code.k), 3):
                word[t] ^= rng.randint(1, 255)
                rel[t] = 3
            word[36], rel[36] = 0, 0

            # Put the limit exactly at the true codeword's distance, so the first pass rejects it
            first = algo.soft_pass(code, word, rel)
            attempt = first.candidates[3]
            self.assertTrue(attempt.valid and attempt.word == codeword)
            code = algo.Code(code.n, code.check, code.first_root, code.punct, attempt.gd)
            result = algo.soft_pass(code, word, rel)
            if not algo.parks(code, result):
                continue
            resumed, _, _ = self.resume_against_fresh(code, codeword, word, rel, [36], [codeword[36]], [10])
            chosen = resumed.decision.candidate
            self.assertEqual([c.m for c in resumed.tail.checkpoints], [])
            self.assertEqual((chosen.m, chosen.gd, chosen.word), (6, attempt.gd - 10, codeword))
            parked = algo.park(code, word, rel, result)
            self.assertNotEqual(literal_decision(resumed.code, resumed, parked), (6, attempt.gd - 10))
            return
        self.fail("no word parked")

    def test_old_attempts_scored_again(self):
        say("resume: old attempts win after a resume, with and without a body replay")
        rng = random.Random(SEED + 12)
        found = {"end": 0, "replay": 0, "literal": 0}
        for _ in range(400):
            code = punctured_code(rng, False)
            code = algo.Code(code.n, code.check, code.first_root, code.punct, rng.choice([algo.ACCEPT_ALWAYS, 0]))
            codeword, word, rel = random_word(rng, code)
            held = code.held()
            arrived = sorted(rng.sample(held, rng.randint(1, len(held))))
            symbols = [codeword[t] for t in arrived]
            rels = [rng.randint(0, 15) for _ in arrived]
            resumed, fresh, _ = self.resume_against_fresh(code, codeword, word, rel, arrived, symbols, rels)
            chosen = resumed.decision.candidate
            parked_limit = algo.last_attempt(code)
            if chosen is not None and 0 < chosen.m <= parked_limit:
                found["replay" if resumed.old_body_replay else "end"] += 1
            parked = algo.park(code, word, rel, algo.soft_pass(code, word, rel))
            got = None if chosen is None else (chosen.m, chosen.gd)
            found["literal"] += literal_decision(resumed.code, resumed, parked) != got
            if all(found.values()):
                break
        say(f"resume: old attempt chosen at its last checkpoint {found['end']} times, with a body replay "
            f"{found['replay']} times, {found['literal']} decisions need the old attempts")
        self.assertTrue(all(found.values()), found)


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

    def resume_words(self, rng, code):
        """Parked RS(255,223) words with the last 8 check symbols held back, and the 8 symbols to resume."""
        words = []
        for shape in ["12 errors", "14 errors", "16 errors", "14 errors, 2 new wrong", "clean, 8 new wrong"]:
            for _ in range(8):
                codeword = encode(code, [rng.randrange(256) for _ in range(code.k)])
                word = list(codeword)
                if shape.startswith("clean"):
                    rel = [rng.randint(6, 10) for _ in range(code.n)]
                    wrong = []
                else:
                    rel = [rng.randint(12, 15) for _ in range(code.n)]
                    wrong = rng.sample([t for t in range(code.n) if t not in code.held()], int(shape.split()[0]))
                for t in wrong:
                    word[t] ^= rng.randint(1, 255)
                    rel[t] = rng.randint(0, 6)
                for t in code.held():
                    word[t], rel[t] = 0, 0
                symbols = [codeword[t] for t in code.held()]
                rels = [rng.randint(8, 15) for _ in symbols]
                new_wrong = 8 if "8 new" in shape else 2 if "2 new" in shape else 0
                for index in rng.sample(range(8), new_wrong):
                    symbols[index] ^= rng.randint(1, 255)
                    rels[index] = rng.randint(0, 4)
                words.append((shape, word, rel, symbols, rels))
        return words

    def test_rs255_223_resume_budget(self):
        say("schedule: RS(255,223), last 8 check symbols held back, resumed with all 8")
        rng = random.Random(SEED + 13)
        worst = {}
        extra = {}
        parked_words = 0
        for accept in (algo.ACCEPT_FORNEY, algo.ACCEPT_ALWAYS):
            code = algo.Code(255, 32, 0, 0xFF << 24, accept)
            self.assertEqual(code.held(), list(range(247, 255)))
            for shape, word, rel, symbols, rels in self.resume_words(rng, code):
                result = algo.soft_pass(code, word, rel)
                if accept == algo.ACCEPT_FORNEY:
                    self.assertTrue(algo.parks(code, result), shape)
                    parked_words += 1
                parked = algo.park(code, word, rel, result)
                resumed = algo.resume(parked, symbols, rels, 0xFF << 24)
                self.assertEqual(algo.last_attempt(resumed.code), 32)
                key = f"{shape}, {'parked' if accept == algo.ACCEPT_FORNEY else 'accept always'}"
                extra[key] = max(extra.get(key, 0), len(resumed.tail.script))
                for stage, cycles in resumed.cycles.items():
                    worst[stage] = max(worst.get(stage, 0), cycles)
                worst[key] = max(worst.get(key, 0), resumed.cycles["total"])
        say(f"schedule: {parked_words} words failed their first pass at the reset limit")
        for key, steps in extra.items():
            say(f"  {key:40s} {steps:3d} extra steps, {worst[key]:4d} cycles")
        for stage in ("context load", "sort", "tail row", "body rows", "old body replay", "replay and check", "total"):
            if stage in worst:
                say(f"  {stage:18s} {worst[stage]:4d} cycles")
        self.assertLessEqual(max(extra.values()), 2 * 32 - 24)
        self.assertLessEqual(worst["total"], 300)


if __name__ == "__main__":
    unittest.main(verbosity=2)

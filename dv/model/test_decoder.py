"""Hard decoder checks against reedsolo and the specification's rules."""

import random
import unittest

import decoder
import field as gf
import records as rec
import rscode
import xcheck
from rscode import Profile


def damage(rng, profile, codeword, errors, erasures, wrong_erasures=True):
    """Received word and reliabilities with errors at reliable and erasures at unreliable positions."""
    word = list(codeword)
    rel = [15] * profile.n
    held = set(profile.held_positions())
    for position in held:
        word[position] = 0
    free = [position for position in range(profile.n) if position not in held]
    chosen = rng.sample(free, min(len(free), errors + erasures))
    for position in chosen[:erasures]:
        rel[position] = 0
        if wrong_erasures:
            word[position] ^= rng.randrange(256)
    for position in chosen[erasures:]:
        word[position] ^= rng.randrange(1, 256)
    return word, rel


class HardDecoderTest(unittest.TestCase):

    def test_cyclic_words_against_reedsolo(self):
        print("decoder: 600 cyclic words against reedsolo, inside and outside the radius")
        rng = random.Random(11)
        outcomes = {}
        for _ in range(600):
            n = rng.randint(16, 255)
            check = rng.randint(2, min(32, n - 1))
            profile = Profile(n=n, check=check, first_root=rng.randrange(256), policy=0, erase_thresh=1,
                              punct=rng.getrandbits(check) if rng.random() < 0.2 else 0)
            if len(profile.held_positions()) == check:
                continue
            codeword = rscode.encode(profile, [rng.randrange(256) for _ in range(profile.k)])
            budget = check - len(profile.held_positions())
            erasures = rng.randint(0, budget - 1)
            errors = rng.randint(0, (budget - erasures) // 2 + 2)
            word, rel = damage(rng, profile, codeword, errors, erasures)
            outcome = decoder.hard_decode(profile, word, rel)
            erased = decoder.threshold_erasures(profile, rel)
            if len(erased) >= check:
                continue
            mine = outcome.word if outcome.writes_data else None
            self.assertEqual(mine, xcheck.reedsolo_decode(profile, word, erased), profile.describe())
            if 2 * errors + len(erased) <= check:
                self.assertEqual(mine[:profile.k], codeword[:profile.k])
            outcomes[outcome.result] = outcomes.get(outcome.result, 0) + 1
        self.assertGreater(outcomes.get(rec.RES_FAILED, 0), 50)
        self.assertGreater(outcomes.get(rec.RES_CORRECTED, 0), 200)

    def test_extended_words_inside_the_radius(self):
        print("decoder: 400 extended words with the extension in error, erased and held back")
        rng = random.Random(12)
        for trial in range(400):
            check = rng.randint(2, 32)
            mode = ("error", "erase", "held", "clean")[trial % 4]
            punct = 1 << (check - 1) if mode == "held" else 0
            profile = Profile(n=256, check=check, first_root=rng.randrange(256), punct=punct, policy=0,
                              erase_thresh=1)
            codeword = rscode.encode(profile, [rng.randrange(256) for _ in range(profile.k)])
            word = list(codeword)
            rel = [15] * 256
            used = 0
            if mode == "error":
                word[255] ^= rng.randrange(1, 256)
                used = 2
            elif mode == "erase":
                rel[255] = 0
                word[255] ^= rng.randrange(256)
                used = 1
            elif mode == "held":
                word[255] = 0
                used = 1
            if check - used < 1:
                continue
            erasures = rng.randint(0, check - used - 1)
            errors = (check - used - erasures) // 2
            chosen = rng.sample(range(255), erasures + errors)
            for position in chosen[:erasures]:
                rel[position] = 0
                word[position] ^= rng.randrange(256)
            for position in chosen[erasures:]:
                word[position] ^= rng.randrange(1, 256)
            outcome = decoder.hard_decode(profile, word, rel)
            self.assertTrue(outcome.writes_data, f"{profile.describe()} {mode}: {outcome.reason}")
            self.assertEqual(outcome.word[:profile.k], codeword[:profile.k])
            if mode != "held":
                self.assertEqual(outcome.word, codeword)

    def test_extended_words_outside_the_radius_never_give_a_non_codeword(self):
        rng = random.Random(13)
        for _ in range(100):
            profile = Profile(n=256, check=rng.randint(2, 32), policy=0)
            codeword = rscode.encode(profile, [rng.randrange(256) for _ in range(profile.k)])
            word, rel = damage(rng, profile, codeword, profile.check // 2 + rng.randint(1, 10), 0)
            outcome = decoder.hard_decode(profile, word, rel)
            if outcome.writes_data:
                self.assertFalse(any(rscode.syndromes(profile, outcome.word)))

    def test_every_check_symbol_held_back_fails(self):
        profile = Profile(n=40, check=4, punct=0xF, policy=0)
        codeword = rscode.encode(profile, [0] * profile.k)
        word = codeword[:36] + [0] * 4
        self.assertEqual(decoder.hard_decode(profile, word, [15] * 40).result, rec.RES_FAILED)

    def test_zero_syndrome_is_ok_even_past_d_minus_1_erasures(self):
        rng = random.Random(14)
        profile = Profile(n=255, check=32, policy=0, erase_thresh=8)
        codeword = rscode.encode(profile, [rng.randrange(256) for _ in range(profile.k)])
        for count in (1, 31, 32, 33, 255):
            rel = [15] * 255
            for position in rng.sample(range(255), count):
                rel[position] = 3
            outcome = decoder.hard_decode(profile, codeword, rel)
            self.assertEqual((outcome.result, outcome.errors, outcome.erasures), (rec.RES_OK, 0, count))

    def test_d_minus_1_erasures_with_a_nonzero_syndrome_fail(self):
        rng = random.Random(15)
        profile = Profile(n=255, check=32, policy=0, erase_thresh=4)
        codeword = rscode.encode(profile, [rng.randrange(256) for _ in range(profile.k)])
        word, rel = damage(rng, profile, codeword, 1, 32, wrong_erasures=False)
        self.assertEqual(decoder.hard_decode(profile, word, rel).result, rec.RES_FAILED)
        word, rel = damage(rng, profile, codeword, 0, 32)
        self.assertEqual(decoder.hard_decode(profile, word, rel).result, rec.RES_FAILED)

    def test_syndromes_x_then_zeros_fail(self):
        for check, first_root in ((32, 0), (7, 5), (2, 100)):
            profile = Profile(n=200, check=check, first_root=first_root, policy=0)
            codeword = rscode.encode(profile, [1] * profile.k)
            factor = [1]
            for j in range(1, check):
                factor = gf.poly_mul(factor, [gf.alpha_pow(first_root + j), 1])
            word = list(codeword)
            for offset, value in enumerate(reversed(factor)):
                word[profile.n - len(factor) + offset] ^= value
            synd = rscode.syndromes(profile, word)
            self.assertTrue(synd[0] and not any(synd[1:]))
            self.assertEqual(decoder.hard_decode(profile, word, [15] * 200).result, rec.RES_FAILED)

    def test_erased_symbols_that_were_right(self):
        rng = random.Random(16)
        profile = Profile(n=255, check=32, policy=0, erase_thresh=5)
        codeword = rscode.encode(profile, [rng.randrange(256) for _ in range(profile.k)])
        word, rel = damage(rng, profile, codeword, 3, 20, wrong_erasures=False)
        outcome = decoder.hard_decode(profile, word, rel)
        self.assertEqual((outcome.result, outcome.errors, outcome.erasures), (rec.RES_CORRECTED, 3, 20))
        self.assertEqual(outcome.word, codeword)

    def test_puncture_example_of_the_specification(self):
        profile = Profile(n=20, check=4, first_root=1, punct=0x8, policy=1)
        codeword = rscode.encode(profile, list(range(1, 17)))
        word = codeword[:19] + [0]
        word[5] ^= 0x07
        rel = [15] * 20
        rel[5], rel[9], rel[12] = 2, 2, 7
        self.assertEqual(rscode.syndromes(profile, word), [0x0F, 0x3E, 0x5A, 0xF8])
        outcome = decoder.hard_decode(profile, word, rel)
        self.assertEqual((outcome.result, outcome.errors, outcome.erasures), (rec.RES_CORRECTED, 1, 1))
        self.assertEqual(outcome.word[:16], list(range(1, 17)))


if __name__ == "__main__":
    unittest.main()

"""GMD model checks against reedsolo and the specification's examples."""

import unittest

import decoder
import records as rec
import rscode
import soft
import xcheck
from rscode import Profile
from scenario import Scenario


class SoftTest(unittest.TestCase):

    def test_puncture_example_of_the_specification(self):
        profile = Profile(n=20, check=4, first_root=1, punct=0x8, policy=2)
        codeword = rscode.encode(profile, list(range(1, 17)))
        word = codeword[:19] + [0]
        word[5] ^= 0x07
        rel = [15] * 20
        rel[5], rel[9], rel[12] = 2, 2, 7
        self.assertEqual(soft.reliability_order(profile, rel)[-4:], [12, 5, 9, 19])
        outcome = soft.decode(profile, word, rel)
        self.assertEqual((outcome.result, outcome.errors, outcome.erasures, outcome.gd),
                         (rec.RES_CORRECTED_SOFT, 1, 2, 53))

    def test_order_breaks_ties_by_position_and_puts_held_back_last(self):
        profile = Profile(n=20, check=4, punct=0x5)
        rel = [7] * 20
        rel[3] = 2
        order = soft.reliability_order(profile, rel)
        self.assertEqual(order[-3:], [3, 16, 18])
        self.assertEqual(order[:3], [0, 1, 2])

    def test_every_accepted_attempt_matches_reedsolo(self):
        print("soft: every accepted attempt of 60 channel words against reedsolo")
        scenario = Scenario("soft_attempts", 21)
        for policy_word in range(60):
            profile = Profile(n=rng_choice(policy_word, (255, 120, 60)), check=rng_choice(policy_word, (32, 17, 8)),
                              first_root=policy_word, policy=2)
            word, rel = scenario.make_word(profile, {"channel": 4.5 + (policy_word % 3) * 0.5})
            order = soft.reliability_order(profile, rel)
            for equations in range(0, profile.check, 2):
                erasures = profile.check - equations
                erased = set(order[profile.n - erasures:])
                errata = decoder.errata_decode(profile, word, erased)
                reference = xcheck.reedsolo_decode(profile, word, erased)
                if erasures < profile.check:
                    self.assertEqual(errata.word if errata.ok else None, reference)

    def test_accept_limit_on_the_review_case(self):
        strict = Profile(n=255, check=32, policy=1, accept=0)
        loose = Profile(n=255, check=32, policy=1, accept=0x1FFF)
        spec = {"low": 32, "low_wrong": 20, "low_wrong_rel": [5, 5], "low_rel": [4, 4], "high_rel": [15, 15]}

        # Attempts with s < d-1 often accept another codeword, so take a word where none does
        for seed in range(100):
            word, rel = Scenario("accept", seed).make_word(strict, spec)
            order = soft.reliability_order(strict, rel)
            if not any(decoder.errata_decode(strict, word, set(order[255 - erasures:])).ok
                       for erasures in range(2, 32, 2)) and decoder.errata_decode(strict, word, set()).ok is False:
                break
        self.assertEqual(soft.decode(strict, word, rel).result, rec.RES_FAILED)
        outcome = soft.decode(loose, word, rel)
        self.assertEqual((outcome.result, outcome.erasures, outcome.gd), (rec.RES_CORRECTED_SOFT, 32, 532))

    def test_odd_check_corrects_with_one_erasure(self):
        scenario = Scenario("odd", 23)
        profile = Profile(n=255, check=31, policy=1)
        spec = {"low": 1, "low_wrong": 1, "low_rel": [0, 0], "errors": 15, "high_rel": [10, 15]}
        word, rel = scenario.make_word(profile, spec)
        self.assertEqual(decoder.hard_decode(profile, word, rel).result, rec.RES_FAILED)
        outcome = soft.decode(profile, word, rel)
        self.assertEqual((outcome.result, outcome.errors, outcome.erasures), (rec.RES_CORRECTED_SOFT, 15, 1))

    def test_reliable_error_beside_clean_erasures_is_corrected_on_the_soft_path(self):
        scenario = Scenario("case1", 24)
        profile = Profile(n=255, check=32, policy=1, erase_thresh=4)
        word, rel = scenario.make_word(profile, {"low": 32, "low_wrong": 0, "errors": 1})
        self.assertEqual(decoder.hard_decode(profile, word, rel).result, rec.RES_FAILED)
        outcome = soft.decode(profile, word, rel)
        self.assertEqual((outcome.result, outcome.errors, outcome.erasures), (rec.RES_CORRECTED_SOFT, 1, 0))


def rng_choice(index, values):
    return values[index % len(values)]


if __name__ == "__main__":
    unittest.main()

"""GMD model checks against reedsolo and the specification's examples."""

import dataclasses
import unittest

import decoder
import link
import records as rec
import rscode
import soft
import xcheck
from records import Descriptor
from rscode import Profile
from scenario import Scenario


def distance(candidate, word, rel, held):
    """Generalized distance written out again from its table."""
    total = 0
    for position, (new, old) in enumerate(zip(candidate, word)):
        if position in held:
            total += 15
        else:
            total += 15 - rel[position] if new == old else 15 + rel[position]
    return total


def puncture_example():
    profile = Profile(n=20, check=4, first_root=1, punct=0x8, policy=2)
    codeword = rscode.encode(profile, list(range(1, 17)))
    word = codeword[:19] + [0]
    word[5] ^= 0x07
    rel = [15] * 20
    rel[5], rel[9], rel[12] = 2, 2, 7
    return profile, codeword, word, rel


class SoftTest(unittest.TestCase):

    def test_puncture_example_of_the_specification(self):
        profile, codeword, word, rel = puncture_example()
        self.assertEqual(codeword[16:], [0x77, 0x5A, 0x23, 0x76])
        self.assertEqual(soft.reliability_order(profile, rel)[-4:], [12, 5, 9, 19])
        outcome = soft.decode(profile, word, rel)
        self.assertEqual((outcome.result, outcome.errors, outcome.erasures, outcome.gd),
                         (rec.RES_CORRECTED_SOFT, 1, 2, 53))
        self.assertEqual(outcome.word[:16], list(range(1, 17)))

    def test_order_breaks_ties_by_position_and_puts_held_back_last(self):
        profile = Profile(n=20, check=4, punct=0x5)
        rel = [7] * 20
        rel[3] = 2
        order = soft.reliability_order(profile, rel)
        self.assertEqual(order[-3:], [3, 16, 18])
        self.assertEqual(order[:3], [0, 1, 2])

    def test_every_valid_attempt_matches_reedsolo(self):
        print("soft: every attempt of 60 channel words against reedsolo")
        scenario = Scenario("soft_attempts", 21)
        for index in range(60):
            profile = Profile(n=rng_choice(index, (255, 120, 60)), check=rng_choice(index, (32, 17, 8)),
                              first_root=index, policy=2)
            word, rel = scenario.make_word(profile, {"channel": 4.5 + (index % 3) * 0.5})
            order = soft.reliability_order(profile, rel)
            for equations in range(2, profile.check + 1, 2):
                erasures = profile.check - equations
                erased = set(order[profile.n - erasures:]) if erasures else set()
                errata = decoder.errata_decode(profile, word, erased)
                reference = xcheck.reedsolo_decode(profile, word, erased)
                self.assertEqual(errata.word if errata.ok else None, reference)

    def test_acceptance_limit_applies_to_every_attempt(self):
        print("soft: acceptance limit on attempts with s < d-1")
        profile = Profile(n=255, check=32, policy=2)
        spec = {"errors": 15, "high_rel": [6, 15]}
        for seed in range(50):
            word, rel = Scenario("limit", seed).make_word(profile, spec)
            reference = xcheck.reedsolo_decode(profile, word, set())
            gd = distance(reference, word, rel, set())
            if gd >= 15 * 33:
                break
        self.assertGreaterEqual(gd, 15 * 33)

        # Forney's bound rejects the candidate that every attempt finds
        outcome = soft.decode(profile, word, rel)
        self.assertEqual((outcome.result, outcome.soft, outcome.word), (rec.RES_FAILED, 1, None))

        # ACCEPT = 0x1FFF and ACCEPT = GD+1 take it, ACCEPT = GD does not
        for accept, result in ((rscode.ACCEPT_ALWAYS, rec.RES_CORRECTED_SOFT), (gd + 1, rec.RES_CORRECTED_SOFT),
                               (gd, rec.RES_FAILED)):
            outcome = soft.decode(Profile(n=255, check=32, policy=2, accept=accept), word, rel)
            self.assertEqual(outcome.result, result, f"ACCEPT {accept}")
            if result == rec.RES_CORRECTED_SOFT:
                self.assertEqual((outcome.word, outcome.gd, outcome.erasures, outcome.errors), (reference, gd, 0, 15))

    def test_d1_attempt_only_when_nothing_else_is_accepted(self):
        strict = Profile(n=255, check=32, policy=1, accept=0)
        loose = Profile(n=255, check=32, policy=1, accept=rscode.ACCEPT_ALWAYS)
        spec = {"low": 32, "low_wrong": 20, "low_wrong_rel": [5, 5], "low_rel": [4, 4], "high_rel": [15, 15]}

        # Take a word where no attempt with s < d-1 finds a codeword
        for seed in range(100):
            word, rel = Scenario("accept", seed).make_word(strict, spec)
            order = soft.reliability_order(strict, rel)
            if not any(decoder.errata_decode(strict, word, set(order[255 - erasures:])).ok
                       for erasures in range(0, 32, 2)):
                break
        self.assertEqual(soft.decode(strict, word, rel).result, rec.RES_FAILED)

        # 20 wrong at reliability 5 and 12 right at 4 give 20 x 20 + 12 x 11
        outcome = soft.decode(loose, word, rel)
        self.assertEqual((outcome.result, outcome.erasures, outcome.gd), (rec.RES_CORRECTED_SOFT, 32, 532))

    def test_ties_go_to_the_larger_attempt(self):
        scenario = Scenario("tie", 25)
        profile = Profile(n=255, check=32, policy=2)
        word, rel = scenario.make_word(profile, {"errors": 3, "high_rel": [15, 15]})
        outcome = soft.decode(profile, word, rel)
        self.assertEqual((outcome.result, outcome.errors, outcome.erasures, outcome.gd),
                         (rec.RES_CORRECTED_SOFT, 3, 0, 90))

    def test_odd_check_corrects_with_one_erasure(self):
        scenario = Scenario("odd", 23)
        profile = Profile(n=255, check=31, policy=1)
        spec = {"low": 1, "low_wrong": 1, "low_rel": [0, 0], "errors": 15, "high_rel": [15, 15]}
        word, rel = scenario.make_word(profile, spec)
        self.assertEqual(decoder.hard_decode(profile, word, rel).result, rec.RES_FAILED)
        outcome = soft.decode(profile, word, rel)
        self.assertEqual((outcome.result, outcome.errors, outcome.erasures, outcome.gd),
                         (rec.RES_CORRECTED_SOFT, 15, 1, 15 * 30 + 15))

        # Less reliable neighbours push the same candidate past 15d
        word, rel = scenario.make_word(profile, dict(spec, high_rel=[10, 14]))
        self.assertEqual(soft.decode(profile, word, rel).result, rec.RES_FAILED)

    def test_reliable_error_beside_clean_erasures_is_corrected_on_the_soft_path(self):
        scenario = Scenario("case1", 24)
        profile = Profile(n=255, check=32, policy=1, erase_thresh=4)
        spec = {"low": 32, "low_wrong": 0, "errors": 1, "low_rel": [3, 3], "high_rel": [15, 15]}
        word, rel = scenario.make_word(profile, spec)
        self.assertEqual(decoder.hard_decode(profile, word, rel).result, rec.RES_FAILED)
        outcome = soft.decode(profile, word, rel)
        self.assertEqual((outcome.result, outcome.errors, outcome.erasures, outcome.gd),
                         (rec.RES_CORRECTED_SOFT, 1, 0, 32 * 12 + 30))

    def test_few_words_meet_forney_at_the_channel_points(self):
        profile = Profile(n=255, check=32, policy=2)
        scenario = Scenario("forney", 26)

        # Count the words whose sent codeword is under 15d, the only ones ACCEPT 0 can correct
        for esn0 in (4.5, 5.0, 5.5):
            under = 0
            for _ in range(100):
                word, rel = scenario.make_word(profile, {"channel": esn0})
                distance = soft.generalized_distance(profile, scenario.last_codeword, word, rel)
                under += int(distance < profile.accept_limit())
            self.assertLessEqual(under, 5, f"{under} of 100 words under 15d at {esn0} dB")

        # Decide a few words at the use-case-1 point with ACCEPT at its reset value
        corrected = 0
        for _ in range(6):
            word, rel = scenario.make_word(profile, {"channel": 5.0})
            corrected += int(soft.decode(profile, word, rel).result == rec.RES_CORRECTED_SOFT)
        self.assertLessEqual(corrected, 1)

    # Known to fail: the decision takes the d-1 attempt only when no other candidate is accepted,
    # and with ACCEPT 0x1FFF an attempt with 30 erasures finds another codeword for most of these
    # words, so the claim for 0x1FFF in the interface specification does not hold for them
    @unittest.expectedFailure
    def test_accept_always_corrects_every_pattern_that_one_attempt_corrects(self):
        profile = Profile(n=255, check=32, policy=1, accept=rscode.ACCEPT_ALWAYS)
        spec = {"low": 32, "low_wrong": 20, "low_wrong_rel": [5, 5], "low_rel": [4, 4], "high_rel": [15, 15]}
        scenario = Scenario("always", 27)
        for _ in range(4):
            word, rel = scenario.make_word(profile, spec)
            self.assertEqual(soft.decode(profile, word, rel).word, scenario.last_codeword)


class ParkTest(unittest.TestCase):

    def test_failure_parks_only_with_park_and_held_back_positions(self):
        profile, _, word, rel = puncture_example()
        tight = Profile(n=20, check=4, first_root=1, punct=0x8, policy=2, accept=40)
        self.assertEqual(soft.decode(tight, word, rel).result, rec.RES_FAILED)
        self.assertEqual(soft.decode(tight, word, rel, park=1).result, rec.RES_FAILED_PARKED)
        self.assertEqual(soft.decode(profile, word, rel, park=1).result, rec.RES_CORRECTED_SOFT)

        # Nothing held back, so a failure with PARK does not park
        unpunctured = Profile(n=20, check=4, first_root=1, policy=0, accept=40)
        codeword = rscode.encode(unpunctured, list(range(1, 17)))
        word = list(codeword)
        for position in (1, 2, 3):
            word[position] ^= 0x11
        self.assertEqual(soft.decode(unpunctured, word, [15] * 20, park=1).result, rec.RES_FAILED)

    def test_park_sends_a_hard_failure_of_policy_0_to_the_soft_path(self):
        scenario = Scenario("park", 26)
        profile = Profile(n=255, check=32, punct=0xFF000000, policy=0)
        word, rel = scenario.make_word(profile, {"errors": 13, "high_rel": [15, 15]})
        self.assertEqual(soft.decode(profile, word, rel).result, rec.RES_FAILED)
        outcome = soft.decode(profile, word, rel, park=1)
        self.assertEqual((outcome.result, outcome.soft), (rec.RES_FAILED_PARKED, 1))

    def test_resume_of_the_puncture_example(self):
        _, codeword, word, rel = puncture_example()
        tight = Profile(n=20, check=4, first_root=1, punct=0x8, policy=2, accept=40)
        parked = soft.parked_state(tight, word, rel)
        self.assertEqual((parked.held, parked.held_mask()), ([19], 0x8))
        self.assertFalse(soft.resume_mask_ok(parked, 0x4))

        # The new symbol goes after the old received order, so the tail stays 12, 5, 9, 19
        outcome, follow = soft.resume(parked, 0x8, [0x76], [0xFF])
        self.assertIsNone(follow)
        self.assertEqual((outcome.result, outcome.errors, outcome.erasures, outcome.gd),
                         (rec.RES_CORRECTED_SOFT, 1, 0, 8 + 13 + 17 + 0))
        self.assertEqual(outcome.word, codeword)

    def test_resume_equals_a_fresh_decode_in_the_resume_order(self):
        print("soft: 20 resumes against fresh decodes of the combined word")
        scenario = Scenario("resume", 27)
        profile = Profile(n=255, check=32, punct=0xFF000000, policy=1)
        for trial in range(20):
            word, rel = scenario.make_word(profile, {"errors": 12 + trial % 6, "high_rel": [12, 15]})
            codeword = scenario.last_codeword
            parked = soft.parked_state(profile, word, rel)
            mask = 0x0F000000 if trial % 2 else 0xFF000000
            carried = [profile.k + i for i in range(32) if (mask >> i) & 1]
            symbols = [codeword[position] for position in carried]
            reliabilities = [trial % 16] * len(carried)
            decided = soft.resume_decision(parked, mask, symbols, reliabilities)
            outcome, follow = decided.soft, decided.follow

            combined = list(word)
            combined_rel = list(rel)
            for position, symbol, value in zip(carried, symbols, reliabilities):
                combined[position] = symbol
                combined_rel[position] = value
            held = [position for position in profile.held_positions() if position not in carried]
            order = parked.received_order + carried + held
            fresh = soft.gmd_decode(profile, combined, combined_rel, order, held)
            self.assertEqual((outcome.result in (rec.RES_FAILED, rec.RES_FAILED_PARKED), outcome.word, outcome.gd),
                             (fresh.result == rec.RES_FAILED, fresh.word, fresh.gd))
            if outcome.writes_data:
                self.assertEqual(outcome.gd, distance(outcome.word, combined, combined_rel, set(held)))
            self.assertEqual(decided.outcome.result == rec.RES_FAILED_PARKED,
                             bool(held) and not decided.outcome.writes_data)
            self.assertEqual(follow is not None, decided.outcome.result == rec.RES_FAILED_PARKED)
            if follow is not None:
                self.assertEqual(follow.held, held)

    def test_resume_takes_the_hard_decision_first_under_policy_0_and_1(self):
        print("soft: resumes under each policy against a fresh DECODE with PARK of the combined word")
        scenario = Scenario("resume_policies", 29)
        rng = scenario.rng
        counts = {}
        for trial in range(36):
            policy = trial % 3
            profile = Profile(n=255, check=32, punct=0xFF000000, policy=policy, erase_thresh=rng.choice([0, 4, 8]),
                              accept=rng.choice([0, 0x1FFF]))
            word, rel = scenario.make_word(profile, {"errors": [10, 17], "high_rel": [9, 15], "low": [0, 4],
                                                     "low_rel": [0, 7], "low_wrong": [0, 2]})
            codeword = scenario.last_codeword
            parked = soft.parked_state(profile, word, rel)
            mask = rng.choice([0x01000000, 0x0F000000, 0xFF000000])
            carried = [profile.k + i for i in range(32) if (mask >> i) & 1]
            symbols = [codeword[position] for position in carried]
            reliabilities = [rng.randrange(16) for _ in carried]
            decided = soft.resume_decision(parked, mask, symbols, reliabilities)

            # The hard decision of a fresh DECODE with PARK sees only the positions still held back
            held = [position for position in profile.held_positions() if position not in carried]
            still = sum(1 << (position - profile.k) for position in held)
            fresh_profile = dataclasses.replace(profile, punct=still)
            combined, combined_rel = decided.combined.word, decided.combined.rel
            hard = decoder.hard_decode(fresh_profile, combined, combined_rel)
            order = parked.received_order + soft.sort_received(carried, combined_rel) + held
            fresh_soft = soft.gmd_decode(profile, combined, combined_rel, order, held)
            hard_wins = policy != 2 and hard.result in (rec.RES_OK, rec.RES_CORRECTED)
            expected = hard if hard_wins else soft.park_if_failed(fresh_soft, 1, held)
            self.assertEqual((decided.outcome.result, decided.outcome.word, decided.outcome.errors,
                              decided.outcome.erasures, decided.outcome.gd, decided.outcome.soft),
                             (expected.result, expected.word, expected.errors, expected.erasures, expected.gd,
                              expected.soft))
            self.assertEqual(decided.soft.word, fresh_soft.word)
            if hard_wins:
                self.assertIsNone(decided.follow)
                self.assertEqual(decided.outcome.word, xcheck.reedsolo_decode(
                    fresh_profile, combined, decoder.threshold_erasures(fresh_profile, combined_rel)))
            key = "hard" if hard_wins else rec.RESULT_NAMES[decided.outcome.result]
            counts[key] = counts.get(key, 0) + 1
        print(f"soft: resume outcomes {sorted(counts.items())}")
        self.assertGreater(counts.get("hard", 0), 3)
        self.assertGreater(counts.get("CORRECTED_SOFT", 0), 3)
        self.assertGreater(counts.get("FAILED_PARKED", 0), 3)

    def test_resume_batches_agree_with_the_algorithm_model(self):
        print("soft: resumes in batches against fresh passes of the algorithm model")
        scenario = Scenario("batches", 28)
        rng = scenario.rng
        profiles = [Profile(n=255, check=32, punct=0xFF000000, policy=1),
                    Profile(n=256, check=16, first_root=1, punct=0xF00F, policy=0, accept=400),
                    Profile(n=48, check=11, first_root=7, punct=0x797, policy=1, accept=230)]
        resumes = 0
        for trial in range(12):
            profile = profiles[trial % len(profiles)]
            word, rel = scenario.make_word(profile, {"errors": [profile.check // 2 - 3, profile.check // 2 + 1],
                                                     "high_rel": [12, 15]})
            codeword = scenario.last_codeword
            parked = soft.parked_state(profile, word, rel)
            while parked is not None:
                chosen = rng.sample(parked.held, min(rng.choice([1, 2, 8, 32]), len(parked.held)))
                mask = sum(1 << (position - profile.k) for position in chosen)
                carried = sorted(chosen)
                symbols = [codeword[position] ^ (rng.randrange(1, 256) if rng.random() < 0.2 else 0)
                           for position in carried]
                reliabilities = [rng.randrange(256) for _ in carried]
                combined = soft.combine(parked, mask, symbols, reliabilities)
                decided = soft.resume_decision(parked, mask, symbols, reliabilities)
                outcome, parked = decided.soft, decided.follow
                fresh = link.Expected("r", 0, Descriptor(op=rec.OP_RESUME), profile, combined=combined)
                decision = fresh.result.decision
                self.assertEqual(outcome.writes_data, decision.accepted)
                if decision.accepted:
                    self.assertEqual((outcome.word, outcome.gd, outcome.erasures, outcome.errors),
                                     (decision.candidate.word, decision.candidate.gd, decision.candidate.erasures,
                                      len(decision.candidate.errors)))
                resumes += 1
        self.assertGreater(resumes, 12)


def rng_choice(index, values):
    return values[index % len(values)]


if __name__ == "__main__":
    unittest.main()

"""Encoder checks against reedsolo, galois and the specification's examples."""

import random
import unittest

import numpy as np

import field as gf
import rscode
import xcheck
from rscode import Profile


def random_profile(rng):
    n = rng.randint(16, 255)
    check = rng.randint(2, min(32, n - 1))
    punct = rng.getrandbits(check) if rng.random() < 0.5 else 0
    return Profile(n=n, check=check, first_root=rng.randrange(256), punct=punct)


class EncoderTest(unittest.TestCase):

    def test_random_profiles_against_reedsolo_and_galois(self):
        print("encoder: 60 random profiles against reedsolo and galois")
        rng = random.Random(1)
        for _ in range(60):
            profile = random_profile(rng)
            data = [rng.randrange(256) for _ in range(profile.k)]
            codeword = rscode.encode(profile, data)
            self.assertEqual(codeword, xcheck.reedsolo_encode(profile, data), profile.describe())
            self.assertEqual(codeword, xcheck.galois_encode(profile, data), profile.describe())
            self.assertFalse(any(rscode.syndromes(profile, codeword)))

    def test_first_transmission_leaves_out_exactly_the_held_symbols(self):
        rng = random.Random(2)
        for _ in range(100):
            profile = random_profile(rng)
            data = [rng.randrange(256) for _ in range(profile.k)]
            codeword = rscode.encode(profile, data)
            sent = rscode.first_transmission(profile, codeword)
            held = profile.held_positions()
            self.assertEqual(len(sent), profile.n - bin(profile.punct).count("1"))
            self.assertEqual(sent, [codeword[t] for t in range(profile.n) if t not in held])
            mask = profile.punct
            self.assertEqual(rscode.release(profile, codeword, mask), [codeword[t] for t in held])

    def test_puncture_example_of_the_specification(self):
        profile = Profile(n=20, check=4, first_root=1, punct=0x8)
        self.assertEqual(list(rscode.generator_poly(4, 1)), [0x01, 0x1E, 0xD8, 0xE7, 0x74])
        codeword = rscode.encode(profile, list(range(1, 17)))
        self.assertEqual(codeword[16:], [0x77, 0x5A, 0x23, 0x76])
        self.assertEqual(len(rscode.first_transmission(profile, codeword)), 19)
        self.assertEqual(rscode.release(profile, codeword, 0x8), [0x76])

    def test_extension_example_of_the_specification(self):
        profile = Profile(n=256, check=2, first_root=0)
        codeword = rscode.encode(profile, [0x10, 0x20, 0x30, 0x40] + [0] * (profile.k - 4))
        self.assertEqual(codeword[254], 0x40)
        self.assertEqual(codeword[255], 0x42)
        self.assertEqual(rscode.syndromes(profile, codeword), [0, 0])
        damaged = list(codeword)
        damaged[2] ^= 0x5A
        self.assertEqual(rscode.syndromes(profile, damaged), [0x5A, 0x4C])
        damaged = list(codeword)
        damaged[255] ^= 0x33
        self.assertEqual(rscode.syndromes(profile, damaged), [0, 0x33])

    def test_extended_code_is_mds(self):
        print("encoder: extended code parity checks are MDS")
        rng = random.Random(3)
        for check in (2, 3, 8, 32):
            profile = Profile(n=256, check=check, first_root=rng.randrange(256))
            columns = []
            for position in range(256):
                column = [0] * check
                if position == rscode.EXT_POSITION:
                    column[check - 1] = 1
                else:
                    x_loc = gf.alpha_pow(profile.cyclic_len - 1 - position)
                    column = [gf.power(x_loc, profile.first_root + j) for j in range(check)]
                columns.append(column)
            if check == 2:
                # Every pair of columns, by its determinant
                for i in range(256):
                    for j in range(i + 1, 256):
                        determinant = gf.mul(columns[i][0], columns[j][1]) ^ gf.mul(columns[i][1], columns[j][0])
                        self.assertNotEqual(determinant, 0, f"columns {i} and {j}")
                continue
            subsets = [rng.sample(range(256), check) for _ in range(100)]
            subsets += [rng.sample(range(255), check - 1) + [255] for _ in range(100)]
            for subset in subsets:
                matrix = gf.GF(np.array([columns[t] for t in subset]).T)
                self.assertEqual(np.linalg.matrix_rank(matrix), check, f"check {check}, columns {subset}")

    def test_profile_checks_in_order(self):
        cases = [
            (dict(n=15), 1), (dict(n=300, ext=1), 1), (dict(n=256, ext=0), 2), (dict(n=255, ext=1), 2),
            (dict(check=1), 3), (dict(check=33), 3), (dict(n=20, check=32), 4), (dict(n=16, check=16), 4),
            (dict(check=4, punct=0x10), 5), (dict(policy=3), 6), (dict(n=16, check=15, punct=0x7FFF), 0),
        ]
        for fields, code in cases:
            self.assertEqual(Profile(**fields).check_code(), code, fields)
        self.assertEqual(rscode.PROFILE_RESET.pcode(), 0x002000FF)
        self.assertEqual(rscode.PROFILE_RESET.ppolicy(), 0x00000001)


if __name__ == "__main__":
    unittest.main()

"""Field arithmetic checks."""

import importlib.util
import pathlib
import unittest

import numpy as np

import field as gf

SCRIPT = pathlib.Path(__file__).resolve().parents[2] / "scripts" / "gen_gf_tables.py"


class FieldTest(unittest.TestCase):

    def test_multiply_every_pair_against_galois(self):
        print("field: multiply all 65536 pairs against galois")
        a, b = np.meshgrid(np.arange(256), np.arange(256))
        expected = np.array(gf.GF(a.ravel()) * gf.GF(b.ravel()))
        observed = [gf.mul(int(x), int(y)) for x, y in zip(a.ravel(), b.ravel())]
        self.assertEqual(observed, [int(value) for value in expected])

    def test_inverse_against_galois(self):
        for value in range(1, 256):
            self.assertEqual(gf.inv(value), int(gf.GF(value) ** -1))
        with self.assertRaises(ZeroDivisionError):
            gf.inv(0)

    def test_alpha_is_primitive_with_polynomial_0x11d(self):
        self.assertEqual(gf.EXP[8], 0x1D)
        self.assertEqual(len(set(gf.EXP[:255])), 255)

    def test_tables_match_the_rtl_table_generator(self):
        spec = importlib.util.spec_from_file_location("gen_gf_tables", SCRIPT)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        exp, log, inv = module.build_tables()
        self.assertEqual(exp[:255], gf.EXP[:255])
        self.assertEqual(log[1:], gf.LOG[1:])
        self.assertEqual(inv[1:], [gf.inv(value) for value in range(1, 256)])

    def test_vector_evaluation_matches_horner(self):
        poly = [3, 0, 7, 255, 1]
        points = [0, 1, 2, 77, 255]
        self.assertEqual(gf.eval_many(poly, points), [gf.poly_eval(poly, x) for x in points])


if __name__ == "__main__":
    unittest.main()

"""Every test case expands, and only into commands the testbench knows."""

import pathlib
import re
import tempfile
import unittest

import gen_scenarios

RUNNER = pathlib.Path(__file__).resolve().parents[1] / "tb" / "tb_scenario.svh"
EXTRA = {"case", "alt", "endcase", "end"}


class ScenarioTest(unittest.TestCase):

    def test_cases_expand_with_known_commands(self):
        known = set(re.findall(r'^\s+"(\w+)":', RUNNER.read_text(), re.M)) | EXTRA
        cases = gen_scenarios.load_cases(gen_scenarios.CASES_DIR)
        self.assertGreater(len(cases), 20)
        with tempfile.TemporaryDirectory() as folder:
            for seed in (1, 2):
                for name, case in cases.items():
                    print(f"scenarios: {name} seed {seed}")
                    text = gen_scenarios.build(case, seed).finish()
                    commands = {line.split()[0] for line in text.splitlines() if line}
                    self.assertEqual(commands - known, set(), name)
                    self.assertTrue(text.rstrip().endswith("end"))
                    if case.get("xfail"):
                        self.assertTrue(any(line.startswith("xfail ") for line in text.splitlines()[:3]), name)
            self.assertTrue(pathlib.Path(folder).exists())


if __name__ == "__main__":
    unittest.main()

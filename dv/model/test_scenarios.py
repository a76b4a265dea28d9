"""Every test case expands, and only into commands the testbench knows."""

import pathlib
import re
import tempfile
import unittest

import gen_scenarios

TB_DIR = pathlib.Path(__file__).resolve().parents[1] / "tb"
RUNNERS = [TB_DIR / "tb_scenario.svh", TB_DIR / "tb_engine_mon.sv"]
EXTRA = {"case", "alt", "endcase", "end"}


class ScenarioTest(unittest.TestCase):

    def test_cases_expand_with_known_commands(self):
        commands_known = EXTRA.copy()
        for runner in RUNNERS:
            commands_known |= set(re.findall(r'^\s+"(\w+)":', runner.read_text(), re.M))
        cases = gen_scenarios.load_cases(gen_scenarios.CASES_DIR)
        known = gen_scenarios.load_known_failing()
        self.assertGreater(len(cases), 20)
        with tempfile.TemporaryDirectory() as folder:
            for seed in (1, 2):
                for name, case in cases.items():
                    print(f"scenarios: {name} seed {seed}")
                    text = gen_scenarios.build(case, seed).finish()
                    commands = {line.split()[0] for line in text.splitlines() if line}
                    self.assertEqual(commands - commands_known, set(), name)
                    self.assertTrue(text.rstrip().endswith("end"))
                    flagged = any(line.startswith("xfail ") for line in text.splitlines()[:3])
                    self.assertEqual(flagged, name in known, name)
            self.assertTrue(pathlib.Path(folder).exists())

    def test_known_failing_names_real_tests(self):
        cases = gen_scenarios.load_cases(gen_scenarios.CASES_DIR)
        for name, reason in gen_scenarios.load_known_failing().items():
            self.assertIn(name, cases)
            self.assertTrue(reason.endswith("."), name)


if __name__ == "__main__":
    unittest.main()

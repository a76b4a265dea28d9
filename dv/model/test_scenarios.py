"""Every test case expands, and only into commands the testbench knows."""

import pathlib
import re
import tempfile
import unittest

import gen_scenarios
import known_failing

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
                    flagged = [line for line in text.splitlines()[:3] if line.startswith("xfail ")]
                    self.assertEqual(bool(flagged), name in known, name)
                    if flagged:
                        listed = known[name]
                        self.assertEqual(flagged[0], f"xfail {listed.scope} {listed.reason}", name)
            self.assertTrue(pathlib.Path(folder).exists())

    def test_known_failing_names_real_tests(self):
        cases = gen_scenarios.load_cases(gen_scenarios.CASES_DIR)
        for name, listed in gen_scenarios.load_known_failing().items():
            self.assertIn(name, cases)
            self.assertIn(listed.scope, known_failing.SCOPES, name)
            self.assertTrue(listed.reason.endswith("."), name)

    def test_known_failing_scopes(self):
        lines = {
            "rate": ("top/top_smoke  rate  Misses the target.", ("rate", "Misses the target.")),
            "any": ("top/top_smoke any Fails.  # note", ("any", "Fails.")),
            "no scope": ("top/top_smoke  Misses the target.", None),
            "unknown scope": ("top/top_smoke  perf  Misses the target.", None),
            "scope alone": ("top/top_smoke  rate", None),
            "name alone": ("top/top_smoke", None),
        }
        with tempfile.TemporaryDirectory() as folder:
            path = pathlib.Path(folder) / "known_failing.txt"
            for label, (line, expected) in lines.items():
                path.write_text(f"# list\n{line}\n")
                if expected is None:
                    with self.assertRaises(gen_scenarios.GenerationError, msg=label):
                        gen_scenarios.load_known_failing(path)
                else:
                    self.assertEqual(gen_scenarios.load_known_failing(path), {"top_smoke": expected}, label)

    def test_testbench_knows_the_scopes(self):
        runner = (TB_DIR / "tb_scenario.svh").read_text()
        compared = set(re.findall(r'xfail_scope [!=]= "(\w+)"', runner))
        self.assertEqual(compared, set(known_failing.SCOPES))


if __name__ == "__main__":
    unittest.main()

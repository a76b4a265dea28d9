"""Engine monitor steps of the scenario generator."""

import unittest

import gen_scenarios
from scenario import GenerationError

PROFILE = {"do": "profile", "index": 0, "n": 32, "check": 8, "first_root": 3, "punct": 192, "policy": 2}
PARK = {"op": "decode", "profile": 0, "park": 1, "errors": 4, "high_rel": [15, 15], "expect": "parked"}


def build(steps):
    case = {"name": "engine_steps", "steps": [PROFILE, {"do": "queue", "index": 0, "size_log2": 2}] + steps}
    return gen_scenarios.build(case, 1, known={}).finish().splitlines()


def commands(lines, name):
    return [line.split()[1:] for line in lines if line.split()[0] == name]


def round_trip(jobs):
    return [{"do": "post", "queue": 0, "jobs": jobs}, {"do": "wait", "queues": [0]}, {"do": "check", "queues": [0]}]


class EngineStepsTest(unittest.TestCase):

    def test_context_passes_count_from_the_mark(self):
        print("engine steps: passes of a context since the mark")
        lines = build(round_trip([dict(PARK, ctx=3)]) + [{"do": "eng_mark"}]
                      + round_trip([dict(PARK, ctx=1), dict(PARK, ctx=2)])
                      + round_trip([{"op": "resume", "ctx": 1, "mask": "all", "rel": [15, 15]}])
                      + [{"do": "eng_ctx", "ctx": [1, 2]}])
        self.assertEqual(commands(lines, "eng_ctx"), [["1", "2"], ["2", "1"]])
        with self.assertRaises(GenerationError):
            build([{"do": "eng_mark"}] + round_trip([dict(PARK, ctx=1)]) + [{"do": "eng_ctx", "ctx": [3]}])

    def test_status_writes_follow_the_ring(self):
        print("engine steps: status writes by address, with the ring wrapping")
        lines = build([{"do": "eng_mark"}]
                      + round_trip([{"op": "decode", "profile": 0, "count": 3, "errors": [0, 2]}])
                      + round_trip([{"op": "decode", "profile": 0, "count": 2, "errors": [0, 2]}])
                      + [{"do": "eng_stat_once"}])
        counts = sorted(int(count, 16) for _, count in commands(lines, "eng_stat"))
        self.assertEqual(counts, [1, 1, 1, 2])
        self.assertEqual(lines.count("eng_stat_check"), 1)

    def test_lapse_refuses_a_busy_context_that_parks(self):
        print("engine steps: expiry beside a busy context that would park")
        with self.assertRaises(GenerationError):
            build(round_trip([dict(PARK, ctx=1)]) + [{"do": "post", "queue": 0, "jobs": [dict(PARK, ctx=0)]},
                                                      {"do": "eng_lapse", "release": [1], "busy": [0]}])
        lines = build(round_trip([dict(PARK, ctx=1), dict(PARK, ctx=3)])
                      + [{"do": "eng_lapse", "release": [1], "busy": []}])
        self.assertIn("apbw 14 1 f 0", lines)
        self.assertIn("apbw 10 1 f 0", lines)

    def test_dropped_passes_and_watches_name_hard_resumes(self):
        print("engine steps: RESUME passes that the hard path completes")
        hard = {"do": "profile", "index": 1, "n": 32, "check": 8, "first_root": 3, "punct": 192, "policy": 1}
        park = dict(PARK, profile=1, errors=4, high_rel=[12, 12])
        resume = {"op": "resume", "mask": "all", "rel": [15, 15], "expect": "hard"}
        lines = build([hard] + round_trip([dict(park, ctx=1), dict(park, ctx=2)]) + [{"do": "eng_mark"}]
                      + round_trip([dict(resume, ctx=1), dict(PARK, ctx=3)])
                      + [{"do": "eng_match"}, {"do": "eng_watch", "jobs": [[0, 2]]}])
        self.assertEqual(commands(lines, "eng_match"), [["1"]])
        self.assertEqual(commands(lines, "eng_watch")[0][0], "1")
        with self.assertRaises(GenerationError):
            build(round_trip([dict(PARK, ctx=1)]) + [{"do": "eng_watch", "jobs": [[0, 0]]}])

    def test_overtake_needs_a_lower_priority_queue(self):
        print("engine steps: overtaking queue must have lower priority")
        with self.assertRaises(GenerationError):
            build([{"do": "eng_overtake", "high": [2, 8], "low": 1}])
        self.assertEqual(commands(build([{"do": "eng_overtake", "high": [0, 8], "low": 2}]), "eng_overtake"),
                         [["0", "8", "2"]])


if __name__ == "__main__":
    unittest.main()

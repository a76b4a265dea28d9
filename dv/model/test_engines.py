"""Soft queue choice, head registers and output arbiter for one and more engines."""

import random
import unittest

import engines as eng
from engines import Engines, Word, job_order, take_order


def single_engine_order(words, give_way):
    """Takes and ends of one engine, worked out pass by pass rather than cycle by cycle.

    Today's head register keeps its word until the engine takes it, so a word is chosen when the
    head frees. With give-way the word taken is the most urgent one that arrived before the take.
    """
    remaining = sorted(enumerate(words), key=lambda item: (item[1].arrival, item[0]))
    remaining = [(age, word) for age, (_, word) in enumerate(remaining)]
    schedule = []
    last_take, last_end = None, -1
    while remaining:
        first = min(word.arrival for _, word in remaining)
        if give_way:
            take = max(first + 1, last_end + 1)
            seen = take - 1
        else:
            seen = first if last_take is None else max(last_take, first)
            take = max(seen + 1, last_end + 1)
        age, word = min((item for item in remaining if item[1].arrival <= seen),
                        key=lambda item: (item[1].queue, item[0]))
        remaining.remove((age, word))
        last_take, last_end = take, take + word.length + word.data_beats
        schedule.append((word.label, take, last_end))
    return schedule


def random_words(seed, count):
    generator = random.Random(seed)
    words, cycle = [], 0
    for index in range(count):
        cycle += generator.choice([0, 0, 1, 3, 10, 40])
        context = index if index < eng.NUM_CONTEXTS else None
        words.append(Word(f"w{index}", generator.randrange(eng.NUM_QUEUES), cycle, generator.randint(1, 60),
                          generator.randint(0, 8), context=context))
    return words


class EnginesTest(unittest.TestCase):

    def test_engine_count_comes_from_the_package(self):
        print("engines: engine count from the package")
        self.assertEqual(eng.package_engines("localparam int unsigned NUM_CTX = 16;"), 1)
        self.assertEqual(eng.package_engines("  localparam int unsigned SOFT_ENGINES = 2;\n"), 2)
        with self.assertRaises(ValueError):
            eng.package_engines("localparam int unsigned SOFT_ENGINES = 1;\nlocalparam int unsigned SOFT_ENGINES = 2;")
        self.assertEqual(Engines().engines, eng.package_engines(eng.PACKAGE.read_text()))

    def test_context_words_run_on_engine_c_mod_n(self):
        print("engines: context words pinned to engine c mod N")
        words = [Word("a", 1, 0, 10, context=1), Word("b", 1, 0, 10, context=2), Word("c", 1, 0, 10, context=3)]
        passes, _ = Engines(2).run(words)
        self.assertEqual([passes[label].engine for label in "abc"], [1, 0, 1])
        self.assertEqual(passes["a"].loads, [(0, 1)])
        self.assertEqual(passes["c"].taken, passes["a"].end + 1)

        # Check mixed traffic at two and three engines
        for count in (2, 3):
            passes, _ = Engines(count).run(random_words(5, 40))
            for entry in passes.values():
                if entry.word.context is not None:
                    self.assertEqual(entry.engine, entry.word.context % count, entry.word.label)
            unpinned = {entry.engine for entry in passes.values() if entry.word.context is None}
            self.assertEqual(unpinned, set(range(count)))

    def test_priority_then_age(self):
        print("engines: queue priority, then age, same-cycle words in list order")
        words = [Word("busy", 3, 0, 50), Word("x", 2, 5, 5), Word("y", 1, 5, 5), Word("z", 1, 6, 5),
                 Word("v", 2, 7, 5), Word("p", 0, 8, 5), Word("r", 0, 8, 5)]
        passes, _ = Engines(1).run(words)
        self.assertEqual(take_order(passes), ["busy", "p", "r", "y", "z", "x", "v"])
        self.assertEqual(passes["busy"].taken, 1)
        self.assertEqual(passes["p"].taken, passes["busy"].end + 1)

    def test_fewer_passes_and_tie_to_engine_0(self):
        print("engines: unpinned word to the engine with fewer passes, ties to engine 0")
        words = [Word("a", 1, 0, 100), Word("b", 1, 0, 100), Word("c", 1, 20, 10), Word("d", 1, 21, 10)]
        passes, _ = Engines(2).run(words)
        self.assertEqual([passes[label].engine for label in "abcd"], [0, 1, 0, 1])

        # Keep sending words to engine 0 while engine 1 is busy
        words = [Word("a", 1, 0, 100, context=1), Word("u", 1, 5, 10), Word("v", 1, 30, 10)]
        passes, _ = Engines(2).run(words)
        self.assertEqual((passes["u"].engine, passes["v"].engine), (0, 0))

        # Count a head word, so an urgent word takes the free head rather than displace it
        words = [Word("a", 1, 0, 100, context=0), Word("b", 1, 0, 100, context=1), Word("h", 3, 5, 10, context=2),
                 Word("u", 0, 8, 10)]
        passes, _ = Engines(2).run(words)
        self.assertEqual(passes["u"].loads, [(8, 1)])
        self.assertEqual(passes["h"].loads, [(5, 0)])

        # Count passes taken as well as the head register
        words = [Word("p0", 2, 0, 100, context=0), Word("p2", 2, 0, 100, context=2),
                 Word("p1", 2, 0, 100, context=1), Word("u", 2, 10, 10), Word("v", 2, 11, 10)]
        passes, _ = Engines(2, depth=2).run(words)
        self.assertEqual(passes["p2"].taken, 2)
        self.assertEqual((passes["u"].engine, passes["v"].engine), (1, 0))

    def test_one_choice_per_cycle(self):
        print("engines: one head register loaded per cycle")
        words = [Word(label, 1, 0, 10) for label in "abc"]
        passes, _ = Engines(3).run(words)
        self.assertEqual([passes[label].loads for label in "abc"], [[(0, 0)], [(1, 1)], [(2, 2)]])
        self.assertEqual([passes[label].taken for label in "abc"], [1, 2, 3])

    def test_untaken_head_word_gives_way_to_a_more_urgent_word(self):
        print("engines: untaken head word gives way to a more urgent arrival")
        words = [Word("busy", 2, 0, 100, context=0), Word("h", 2, 3, 10, context=2), Word("same", 2, 4, 10, context=4),
                 Word("u", 0, 10, 10, context=6)]
        passes, _ = Engines(2).run(words)
        self.assertEqual(passes["h"].loads[0], (3, 0))
        self.assertEqual(passes["u"].loads, [(10, 0)])
        self.assertEqual(take_order(passes, 0), ["busy", "u", "h", "same"])
        self.assertEqual(len(passes["h"].loads), 2)

        # Send an urgent word without a context to the free head instead
        words[3] = Word("u", 0, 10, 10)
        passes, _ = Engines(2).run(words)
        self.assertEqual(take_order(passes, 0), ["busy", "h", "same"])
        self.assertEqual((passes["u"].engine, passes["u"].taken), (1, 11))

        # Leave a word that its engine has taken alone
        words = [Word("h", 2, 0, 10, context=0), Word("u", 0, 1, 10, context=2)]
        passes, _ = Engines(2).run(words)
        self.assertEqual(take_order(passes), ["h", "u"])

    def test_pinned_word_waits_while_an_unpinned_word_passes(self):
        print("engines: pinned word waits for its busy engine, unpinned word runs on the other")
        words = [Word("a", 0, 0, 100, context=0), Word("b", 0, 2, 100, context=2), Word("p", 0, 3, 10, context=4),
                 Word("u", 3, 4, 10)]
        passes, _ = Engines(2).run(words)
        self.assertEqual(passes["u"].loads, [(4, 1)])
        self.assertEqual(passes["u"].taken, 5)
        self.assertEqual(take_order(passes, 0), ["a", "b", "p"])
        self.assertEqual(passes["p"].loads, [(passes["b"].taken, 0)])

    def test_head_word_stays_with_its_engine(self):
        print("engines: a word in one head register leaves the choice of the other engine")
        words = [Word("a", 1, 0, 100, context=0), Word("b", 1, 0, 10, context=1), Word("u", 1, 5, 10)]
        passes, _ = Engines(2).run(words)
        self.assertEqual(passes["u"].engine, 0)
        self.assertGreater(passes["u"].taken, passes["a"].end)
        self.assertLess(passes["b"].end, passes["u"].taken)

    def test_arbiter_holds_a_job_and_alternates(self):
        print("engines: arbiter holds a job to its outcome beat and alternates")
        words = [Word("a", 1, 0, 5, 3, context=0), Word("c", 1, 0, 1, 3, context=2), Word("b", 1, 0, 5, 3, context=1)]
        passes, beats = Engines(2, depth=2).run(words)
        self.assertEqual((passes["a"].ready, passes["c"].ready, passes["b"].ready), (6, 7, 8))
        self.assertEqual(job_order(beats), ["a", "b", "c"])
        self.assertEqual([beat[2] for beat in beats], ["a"] * 4 + ["b"] * 4 + ["c"] * 4)
        self.assertEqual([beat[0] for beat in beats], list(range(6, 18)))
        self.assertEqual([beat[3] for beat in beats if beat[2] == "b"], [0, 1, 2, 3])
        self.assertEqual((passes["a"].end, passes["b"].end, passes["c"].end), (9, 13, 17))

        # Check that random traffic never interleaves the beats of two jobs
        for count in (2, 3):
            _, beats = Engines(count).run(random_words(9, 50))
            for (_, _, label, index), (_, _, next_label, next_index) in zip(beats, beats[1:]):
                if next_label != label:
                    self.assertEqual((next_index, index), (0, outcome_index(beats, label)))

    def test_one_engine_runs_every_word_in_queue_order(self):
        print("engines: one engine against the order worked out pass by pass")
        words = [Word("busy", 3, 0, 50), Word("h", 2, 10, 5), Word("u", 0, 20, 5)]
        passes, _ = Engines(1, give_way=False).run(words)
        self.assertEqual(take_order(passes), ["busy", "h", "u"])
        passes, _ = Engines(1).run(words)
        self.assertEqual(take_order(passes), ["busy", "u", "h"])

        gave_way = 0
        for seed in range(20):
            words = random_words(seed, 60)
            for give_way in (False, True):
                passes, _ = Engines(1, give_way=give_way).run(words)
                self.assertEqual({entry.engine for entry in passes.values()}, {0})
                observed = [(entry.word.label, entry.taken, entry.end)
                            for entry in sorted(passes.values(), key=lambda entry: entry.taken)]
                self.assertEqual(observed, single_engine_order(words, give_way), f"seed {seed}")
                gave_way += give_way and sum(len(entry.loads) > 1 for entry in passes.values())
        self.assertGreater(gave_way, 0)

    def test_a_slot_holds_one_waiting_word(self):
        print("engines: a second word on a waiting slot is refused")
        with self.assertRaises(ValueError):
            Engines(1).run([Word("a", 1, 0, 50), Word("b", 1, 1, 5, context=3), Word("c", 1, 2, 5, context=3)])
        with self.assertRaises(ValueError):
            Engines(1).run([Word("a", 1, 0, 50), Word("b", 1, 1, 5, slot=2), Word("c", 1, 2, 5, slot=2)])
        passes, _ = Engines(1).run([Word("a", 1, 0, 5, slot=2), Word("b", 1, 3, 5, slot=2)])
        self.assertEqual(take_order(passes), ["a", "b"])


def outcome_index(beats, label):
    return max(index for _, _, name, index in beats if name == label)


if __name__ == "__main__":
    unittest.main()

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


def random_words(seed, count, resumes=False):
    generator = random.Random(seed)
    words, cycle = [], 0
    for index in range(count):
        cycle += generator.choice([0, 0, 1, 3, 10, 40])
        context = index if index < eng.NUM_CONTEXTS else None
        resume = resumes and context is not None and generator.random() < 0.5
        words.append(Word(f"w{index}", generator.randrange(eng.NUM_QUEUES), cycle, generator.randint(1, 60),
                          generator.randint(0, 8), context=context, resume=resume))
    return words


def replay(case, engines, passes, events):
    """Replay the queue's events and check each against the rules of the soft queue.

    The array holds every word that has arrived and sits in no head register. A word returned in
    a cycle joins it in the next cycle.
    """
    heads = [None] * engines
    array, rejoin = set(), set()
    taken = {}
    by_cycle = {}
    for event in events:
        by_cycle.setdefault(event.cycle, []).append(event)
    last = max(by_cycle) if by_cycle else 0
    for cycle in range(last + 1):
        array |= rejoin
        rejoin = set()
        array |= {label for label, entry in passes.items() if entry.word.arrival == cycle}
        cycle_events = by_cycle.get(cycle, [])
        loads = [event for event in cycle_events if event.kind == "load"]
        case.assertLessEqual(len(loads), 1, f"cycle {cycle}: two loads")
        returned_here = set()
        for position, event in enumerate(cycle_events):
            word = passes[event.label].word
            if event.kind.startswith("take_"):
                case.assertEqual(heads[event.engine], event.label, f"cycle {cycle}: take of a word not offered")
                case.assertEqual(event.kind, "take_" + word.port)
                case.assertNotIn(event.label, taken)
                taken[event.label] = (cycle, event.engine)
                heads[event.engine] = None
            elif event.kind in ("strand", "give_way"):
                case.assertEqual(heads[event.engine], event.label, f"cycle {cycle}: return of a word not in the head")
                case.assertNotIn(event.label, taken, f"cycle {cycle}: a taken word returned")
                if event.kind == "strand":
                    case.assertFalse(word.pinned)
                    others = [event.held[other] for other in range(engines) if other != event.engine]
                    case.assertGreaterEqual(event.held[event.engine], min(others) + 2)
                else:
                    following = cycle_events[position + 1]
                    case.assertEqual((following.kind, following.engine), ("load", event.engine))
                    case.assertLess(passes[following.label].word.queue, word.queue)
                    heads[event.engine] = None
                    returned_here.add(event.label)
                    continue
                heads[event.engine] = None
                returned_here.add(event.label)
            elif event.kind == "load":
                case.assertIn(event.label, array, f"cycle {cycle}: load of a word not in the array")
                permitted = [word.context % engines] if word.pinned else list(range(engines))
                case.assertIn(event.engine, permitted)

                # Find the most urgent word of the array that some permitted engine can take
                def room(label):
                    candidate = passes[label].word
                    allowed = [candidate.context % engines] if candidate.pinned else range(engines)
                    return [engine for engine in allowed
                            if heads[engine] is None or passes[heads[engine]].word.queue > candidate.queue]

                placed = [label for label in array if room(label)]
                best = min(placed, key=lambda label: passes[label].urgency())
                case.assertEqual(event.label, best, f"cycle {cycle}: not the most urgent word")
                fewest = min(room(best), key=lambda engine: (event.held[engine], engine))
                case.assertEqual(event.engine, fewest, f"cycle {cycle}: not the engine with fewer passes")
                heads[event.engine] = event.label
                array.discard(event.label)
        rejoin = returned_here
        case.assertEqual(len(set(label for label in heads if label)), sum(label is not None for label in heads))
    for label, entry in passes.items():
        case.assertEqual(taken[label], (entry.taken, entry.engine), label)


class EnginesTest(unittest.TestCase):

    def test_engine_count_comes_from_the_package(self):
        print("engines: engine count from the package")
        self.assertEqual(eng.package_engines("localparam int unsigned NUM_CTX = 16;"), 1)
        self.assertEqual(eng.package_engines("  localparam int unsigned SOFT_ENGINES = 2;\n"), 2)
        self.assertEqual(eng.package_engines("`ifndef BTH_SOFT_ENGINES\n`define BTH_SOFT_ENGINES 2\n`endif\n"
                                             "  localparam int unsigned SOFT_ENGINES = `BTH_SOFT_ENGINES;\n"), 2)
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

    def test_unpinned_head_word_strands_to_an_idle_engine(self):
        print("engines: untaken unpinned head word goes back when another engine holds two passes fewer")
        words = [Word("a", 1, 0, 100, context=0), Word("b", 1, 0, 10, context=1), Word("u", 1, 5, 10)]
        passes, _ = Engines(2).run(words)
        self.assertEqual(passes["u"].loads[0], (5, 0))
        self.assertEqual(passes["u"].returns, [(passes["b"].end, 0, "strand")])
        self.assertEqual(passes["u"].loads[1], (passes["b"].end + 1, 1))
        self.assertEqual((passes["u"].engine, passes["u"].taken), (1, passes["b"].end + 2))
        self.assertLess(passes["u"].end, passes["a"].end)

        # Keep the word on its engine without the rule
        passes, _ = Engines(2, strand=False).run(words)
        self.assertEqual(passes["u"].engine, 0)
        self.assertGreater(passes["u"].taken, passes["a"].end)

    def test_strand_needs_two_passes_and_no_context(self):
        print("engines: no return at one pass of difference, nor for a word with a context")

        # Leave the word while the other engine still holds a head word
        words = [Word("a", 1, 0, 100, context=0), Word("b", 1, 0, 10, context=1), Word("u", 1, 5, 10),
                 Word("p", 1, 6, 200, context=3)]
        passes, _ = Engines(2).run(words)
        self.assertEqual(passes["p"].loads, [(6, 1)])
        self.assertEqual(passes["u"].returns, [])
        self.assertEqual(passes["u"].engine, 0)
        self.assertGreater(passes["u"].taken, passes["a"].end)

        # Leave a pinned word on its busy engine
        words = [Word("a", 1, 0, 100, context=0), Word("b", 1, 0, 10, context=1), Word("c", 1, 5, 10, context=2)]
        passes, _ = Engines(2).run(words)
        self.assertEqual((passes["c"].engine, passes["c"].returns), (0, []))
        self.assertEqual(passes["c"].taken, passes["a"].end + 1)

    def test_strand_counts_taken_passes_and_keeps_age(self):
        print("engines: stranding counts the passes taken, and the word keeps its age")
        words = [Word("p0", 2, 0, 100, context=0), Word("p2", 2, 0, 100, context=2),
                 Word("p1", 2, 0, 100, context=1), Word("u", 2, 10, 10), Word("v", 2, 11, 10)]
        passes, _ = Engines(2, depth=2).run(words)
        self.assertEqual([passes[label].loads[0][1] for label in ("u", "v")], [1, 0])
        self.assertEqual(passes["v"].taken, passes["p0"].end + 1)
        self.assertEqual(passes["v"].returns, [])

        # Strand v once engine 1 drops to one pass while engine 0 is still full
        words[0] = Word("p0", 2, 0, 300, context=0)
        passes, _ = Engines(2, depth=2).run(words)
        self.assertEqual(passes["v"].returns, [(passes["p1"].end, 0, "strand")])
        self.assertEqual((passes["v"].engine, passes["v"].taken), (1, passes["p1"].end + 2))

        # Load a stranded word ahead of a younger word of its own queue
        words = [Word("a", 1, 0, 100, context=0), Word("b", 1, 0, 10, context=1), Word("u", 1, 5, 10),
                 Word("y", 1, 13, 10)]
        passes, _ = Engines(2).run(words)
        self.assertEqual(passes["u"].returns, [(12, 0, "strand")])
        self.assertEqual((passes["u"].engine, passes["u"].loads[1]), (1, (13, 1)))
        self.assertEqual(passes["y"].loads, [(14, 0), (passes["u"].end + 1, 1)])
        self.assertEqual(passes["y"].returns, [(passes["u"].end, 0, "strand")])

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

    def test_slots_and_one_head_per_engine(self):
        print("engines: 24 waiting slots and one head register per engine")
        words = [Word("busy0", 0, 0, 400, context=0), Word("busy1", 0, 0, 400, context=1)]
        words += [Word(f"s{slot}", 3, 2, 5, slot=slot) for slot in range(eng.STREAM_SLOTS)]
        words += [Word(f"c{context}", 2, 3, 5, context=context) for context in range(2, eng.NUM_CONTEXTS)]
        words += [Word("c0", 2, 4, 5, context=0), Word("c1", 2, 4, 5, context=1)]
        model = Engines(2)
        passes, _ = model.run(words)
        replay(self, 2, passes, model.events)
        self.assertEqual(len(passes), 2 + eng.STREAM_SLOTS + eng.NUM_CONTEXTS)
        self.assertTrue(all(entry.end is not None for entry in passes.values()))
        self.assertEqual(take_order(passes)[:2], ["busy0", "busy1"])
        self.assertTrue(all(passes[f"s{slot}"].taken > passes["c15"].taken for slot in range(eng.STREAM_SLOTS)))

    def test_take_wins_over_give_way(self):
        print("engines: a word taken in a cycle is never given away in that cycle")
        words = [Word("a", 1, 0, 10, context=0), Word("h", 2, 3, 10, context=2), Word("u", 0, 12, 10, context=4)]
        passes, _ = Engines(2).run(words)
        self.assertEqual(passes["a"].end, 11)
        self.assertEqual((passes["h"].taken, passes["h"].returns), (12, []))
        self.assertEqual(passes["u"].loads, [(12, 0)])
        self.assertEqual(take_order(passes, 0), ["a", "h", "u"])

        # Give way one cycle earlier, while the engine cannot take
        words[2] = Word("u", 0, 11, 10, context=4)
        passes, _ = Engines(2).run(words)
        self.assertEqual(passes["h"].returns, [(11, 0, "give_way")])
        self.assertEqual((passes["u"].loads, passes["u"].taken), ([(11, 0)], 12))
        self.assertEqual(take_order(passes, 0), ["a", "u", "h"])

    def test_resume_goes_to_the_resume_port(self):
        print("engines: a RESUME goes to bth_ctx_resume, every other word to bth_sort")
        words = [Word("r", 1, 0, 10, context=3, resume=True), Word("d", 1, 0, 10, context=2), Word("s", 1, 0, 10)]
        model = Engines(2)
        passes, _ = model.run(words)
        takes = {event.label: (event.kind, event.engine) for event in model.events if event.kind.startswith("take_")}
        self.assertEqual(takes, {"r": ("take_resume", 1), "d": ("take_sort", 0), "s": ("take_sort", passes["s"].engine)})
        with self.assertRaises(ValueError):
            Word("bad", 1, 0, 10, resume=True)

    def test_random_traffic_follows_every_rule(self):
        print("engines: random traffic replayed against rules 1 to 9 at two and three engines")
        counted = {"strand": 0, "give_way": 0}
        for count in (2, 3):
            for depth in (1, 2, 3):
                for seed in range(12):
                    model = Engines(count, depth=depth)
                    passes, _ = model.run(random_words(100 * seed + depth, 60, resumes=True))
                    replay(self, count, passes, model.events)
                    for event in model.events:
                        if event.kind in counted:
                            counted[event.kind] += 1
        self.assertGreater(counted["strand"], 0)
        self.assertGreater(counted["give_way"], 0)


def outcome_index(beats, label):
    return max(index for _, _, name, index in beats if name == label)


if __name__ == "__main__":
    unittest.main()

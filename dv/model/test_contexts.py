"""Context table rules of claims, compare-and-set, release and expiry."""

import unittest

import contexts
import records as rec
import rscode
import soft


def parked_word(punct=0xF0):
    profile = rscode.Profile(n=40, check=8, punct=punct, policy=1)
    codeword = rscode.encode(profile, list(range(32)))
    word = [0 if position in profile.held_positions() else symbol for position, symbol in enumerate(codeword)]
    return soft.parked_state(profile, word, [15] * 40), codeword


class ContextTest(unittest.TestCase):

    def setUp(self):
        self.table = contexts.ContextTable()
        self.parked, self.codeword = parked_word()

    def park(self, index, queue):
        self.assertIsNone(self.table.claim_park(index, queue))
        self.table.finish(index, self.parked, self.codeword)

    def test_claim_needs_a_free_context(self):
        self.assertIsNone(self.table.claim_park(3, 1))
        self.assertEqual(self.table.claim_park(3, 1), rec.RES_CTX_NOT_FREE)
        self.assertEqual(self.table.state_register(), contexts.BUSY << 6)
        self.assertEqual(self.table.owner_register(), 1 << 6)
        self.table.finish(3)
        self.assertEqual((self.table.state_register(), self.table.owner_register()), (0, 0))

    def test_resume_is_a_compare_and_set_on_queue_and_state(self):
        self.park(5, 2)
        self.assertEqual(self.table.claim_park(5, 2), rec.RES_CTX_NOT_FREE)
        self.assertEqual(self.table.claim_resume(5, 1, 0xF0), (rec.RES_CTX_NOT_FREE, 0))
        self.assertEqual(self.table.claim_resume(5, 2, 0x08), (rec.RES_MALFORMED, rec.MAL_RESUME_MASK))
        self.assertEqual(self.table.contexts[5].state, contexts.PARKED)
        self.assertIsNone(self.table.claim_resume(5, 2, 0x30))
        self.assertEqual(self.table.contexts[5].state, contexts.BUSY)
        self.assertEqual(self.table.claim_resume(5, 2, 0x30), (rec.RES_CTX_NOT_FREE, 0))
        self.table.finish(5)
        self.assertEqual(self.table.claim_resume(5, 2, 0xF0), (rec.RES_CTX_NOT_FREE, 0))

    def test_release_and_expiry_give_ctx_expired_to_the_parking_queue_only(self):
        self.park(1, 0)
        self.park(2, 3)
        self.table.release(1)
        self.table.expire(2)
        self.assertTrue(self.table.expired_irq)
        self.assertEqual(self.table.claim_resume(1, 0, 0xF0), (rec.RES_CTX_EXPIRED, 0))
        self.assertEqual(self.table.claim_resume(1, 3, 0xF0), (rec.RES_CTX_NOT_FREE, 0))
        self.assertEqual(self.table.claim_resume(2, 3, 0xF0), (rec.RES_CTX_EXPIRED, 0))

        # A new claim ends the history of the old park
        self.assertIsNone(self.table.claim_park(1, 2))
        self.table.finish(1)
        self.assertEqual(self.table.claim_resume(1, 0, 0xF0), (rec.RES_CTX_NOT_FREE, 0))

    def test_release_leaves_free_and_busy_contexts_alone(self):
        self.table.release(7)
        self.assertIsNone(self.table.claim_park(7, 1))
        self.table.release(7)
        self.table.expire(7)
        self.assertEqual(self.table.contexts[7].state, contexts.BUSY)
        self.assertFalse(self.table.expired_irq)

    def test_state_and_owner_registers(self):
        self.park(15, 3)
        self.park(0, 1)
        self.assertEqual(self.table.state_register(), 2 << 30 | 2)
        self.assertEqual(self.table.owner_register(), 3 << 30 | 1)


if __name__ == "__main__":
    unittest.main()

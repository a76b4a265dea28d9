"""Context table: claims, compare-and-set, parking, release and expiry."""

from dataclasses import dataclass

import records as rec

NUM_CONTEXTS = 16

FREE = 0
BUSY = 1
PARKED = 2


@dataclass
class Context:
    state: int = FREE
    owner: int = 0
    parked: object = None
    codeword: list = None
    lapsed_queue: int = -1


class ContextTable:
    """Context states as seen between jobs, with every status write answered."""

    def __init__(self):
        self.contexts = [Context() for _ in range(NUM_CONTEXTS)]
        self.expired_irq = False

    def claim_park(self, index, queue):
        """DECODE with PARK: None when claimed, else the result code."""
        context = self.contexts[index]
        if context.state != FREE:
            return rec.RES_CTX_NOT_FREE
        context.state = BUSY
        context.owner = queue
        context.lapsed_queue = -1
        return None

    def claim_resume(self, index, queue, mask):
        """RESUME compare-and-set: None when claimed, else (result, detail)."""
        context = self.contexts[index]
        if context.state == PARKED and context.owner == queue:
            if mask == 0 or mask & ~context.parked.held_mask():
                return rec.RES_MALFORMED, rec.MAL_RESUME_MASK
            context.state = BUSY
            return None
        if context.state == FREE and context.lapsed_queue == queue:
            return rec.RES_CTX_EXPIRED, 0
        return rec.RES_CTX_NOT_FREE, 0

    def finish(self, index, parked=None, codeword=None):
        """Status write answered: park again or free."""
        context = self.contexts[index]
        if parked is not None:
            context.state = PARKED
            context.parked = parked
            context.codeword = codeword
        else:
            self._free(context)

    def drop(self, index):
        """Job aborted, drained or its status write failed."""
        self._free(self.contexts[index])

    def release(self, index):
        context = self.contexts[index]
        if context.state == PARKED:
            owner = context.owner
            self._free(context)
            context.lapsed_queue = owner

    def expire(self, index):
        if self.contexts[index].state == PARKED:
            self.release(index)
            self.expired_irq = True

    def expire_all(self):
        for index in range(NUM_CONTEXTS):
            self.expire(index)

    def parked_indices(self):
        return [index for index, context in enumerate(self.contexts) if context.state == PARKED]

    @staticmethod
    def _free(context):
        context.state = FREE
        context.owner = 0
        context.parked = None
        context.codeword = None

    # Register images
    def state_register(self):
        return sum(context.state << (2 * index) for index, context in enumerate(self.contexts))

    def owner_register(self):
        return sum((context.owner & 3) << (2 * index) for index, context in enumerate(self.contexts))

"""Per-ID refusal lists at T4, as the architecture document's Per-ID order gives them."""

SEQ_MASK = 0xFF


def older(first, second):
    """True when sequence number first is older than second (8-bit, wrapping)."""
    return 0 < ((second - first) & SEQ_MASK) <= SEQ_MASK >> 1


class RefusalLists:
    """Refused sequence numbers of each (write, slot) that still wait, oldest first."""

    def __init__(self):
        self.lists = {}

    def head(self, key):
        waiting = self.lists.get(key)
        return waiting[0] if waiting else None

    def refuse(self, key, seq, retry=False):
        """List a refusal and return the slot's list.

        A number older than the head goes in front, and replaces the head of
        a read list. Behind the head only a write RETRY is listed, in order.
        """
        waiting = self.lists.setdefault(key, [])
        if seq in waiting:
            return waiting
        if not waiting or older(seq, waiting[0]):
            if key[0]:
                waiting.insert(0, seq)
            else:
                waiting[:] = [seq]
        elif retry:
            place = 0
            while place < len(waiting) and older(waiting[place], seq):
                place += 1
            waiting.insert(place, seq)
        return waiting

    def accept(self, key, seq):
        """An accepted head leaves its list."""
        waiting = self.lists.get(key)
        if waiting and waiting[0] == seq:
            waiting.pop(0)

"""Write-back queue reference model, written from the specification's "Write-back queue" section.

One call of step() is one clock cycle: kill, then issue, then enqueue.
"""


class WbQueue:
    """Age-ordered queue of pending write-backs, oldest first.

    entries holds (addr, codeword) tuples, oldest first; only live entries are kept.
    """

    def __init__(self, depth=2):
        if depth < 1:
            raise ValueError(f"write-back queue depth must be at least 1, got {depth}")
        self.depth = depth
        self.entries = []

    def reset(self):
        """Reset discards every queued write-back."""
        self.entries = []

    def step(self, snoop_addr, wb_slot, enqueue):
        """Advance one cycle and return (issued entry or None, dropped).

        snoop_addr: address of a valid client write snoop this cycle, or None.
        wb_slot: this cycle is a write-back slot.
        enqueue: (addr, codeword) of a result eligible this cycle, or None. Eligible means the
            token is valid, in range, still has wb_ok and the status is corrected. Clearing wb_ok
            of the result leaving stage S on a same-cycle snoop match is the pipeline's job, so
            the caller passes None for such a result; this model does not compare the snoop with
            the incoming result.
        """
        # Kill: a client write cancels every older pending write-back of its address.
        if snoop_addr is not None:
            self.entries = [entry for entry in self.entries if entry[0] != snoop_addr]
        # Issue: the oldest remaining entry leaves in a write-back slot.
        issued = None
        if wb_slot and self.entries:
            issued = self.entries.pop(0)
        # Enqueue: appended behind the remaining entries, or dropped when none is free.
        dropped = False
        if enqueue is not None:
            addr, codeword = enqueue
            if len(self.entries) < self.depth:
                self.entries.append((int(addr), int(codeword)))
            else:
                dropped = True
        return issued, dropped

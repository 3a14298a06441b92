"""Finds every TMR register of a simulated design through VPI: each ns_tmr_reg instance's
replica_q (public through the primitive's own comment), with its replica count and width, so
that the upset tests reach every bit of every register whatever the hierarchy's names."""

from dataclasses import dataclass

from cocotb.handle import HierarchyArrayObject, HierarchyObject

REPLICA_SIGNAL = "replica_q"
MISMATCH_SIGNAL = "mismatch"


@dataclass
class TmrRegister:
    path: str               # hierarchical name below the top, dot-separated
    handle: object          # replica_q: NUM_REP * WIDTH bits, replica r in bits [r*WIDTH +: WIDTH]
    num_rep: int
    width: int

    def flip(self, replica, bit):
        """Inverts one bit of one replica (a deposit: voter refresh heals it at the next edge)."""
        mask = 1 << (replica * self.width + bit)
        value = int(self.handle.value) ^ mask
        self.handle.value = value
        return value


def _children(handle):
    try:
        return list(handle)
    except TypeError:
        return []


def find_tmr_registers(dut, num_rep):
    """Every ns_tmr_reg below dut, in hierarchy order: instances are recognised by their
    replica_q and mismatch signals."""
    found = []

    def visit(scope, prefix):
        names = {}
        for child in _children(scope):
            names[child._name] = child
        if REPLICA_SIGNAL in names and MISMATCH_SIGNAL in names:
            handle = names[REPLICA_SIGNAL]
            total = len(handle)
            assert total % num_rep == 0, f"{prefix}: {total} replica bits for {num_rep} replicas"
            found.append(TmrRegister(prefix.rstrip("."), handle, num_rep, total // num_rep))
            return
        for name, child in sorted(names.items()):
            if isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                visit(child, f"{prefix}{name}.")

    visit(dut, "")
    return found

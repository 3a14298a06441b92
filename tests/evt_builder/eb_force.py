"""Forced states for evt_builder tests: counts added to the packer's pending lost-hit count and
lost-hit total in every replica (and in the packer checker's own counts, when it is bound), so
that saturation at 2**26-1 and 2**32-1 is reached in a few cycles instead of 2**26 losses.

Field positions follow the specification's TMR table: the packer state holds, from the top,
status open, epoch known, known epoch (30), pending count (26), strobes into full registers in
the last cycle (log2(NUM_CH + 1) rounded up) and whether one was drained (1)."""

from evt_builder.eb_model import LOST_MAX, LOST_TOTAL_MAX, LOST_TOTAL_W, LOST_W


def pack_state_fields(num_ch):
    """Bits per replica of the packer state and the lowest bit of its pending count."""
    step_w = num_ch.bit_length()            # log2(NUM_CH + 1), rounded up
    return 1 + 1 + 30 + LOST_W + step_w + 1, step_w + 1


def add_to_field(handle, replicas, width, lsb, field_w, amount):
    """Adds amount to one field of every replica of a replicated register; the field must not
    overflow. Returns the new field values."""
    mask = (1 << field_w) - 1
    value = int(handle.value)
    fields = []
    for replica in range(replicas):
        base = replica * width + lsb
        field = ((value >> base) & mask) + amount
        assert 0 <= field <= mask, f"{handle._path}: field would overflow to {field:#x}"
        value = (value & ~(mask << base)) | (field << base)
        fields.append(field)
    handle.value = value
    return fields


def add_losses(packer, model_packer, num_ch, tmr, pending_add=0, total_add=0, checker=True):
    """Adds pending_add to the pending count and total_add to the lost-hit total, in the design
    (packer: the eb_packer instance), in the model and in the bound checker's counts.

    The design and the checker are written between the falling edge of a cycle in which no word
    was pushed and the next rising edge (a push cannot appear then: it needs a pick and a FIFO
    that is not full, neither of which the counts change), or just after a rising edge; either
    way the addition meets the same cycle's update in design, checker and model alike."""
    replicas = 3 if tmr else 1
    if pending_add:
        width, lsb = pack_state_fields(num_ch)
        add_to_field(packer.u_state_tmr.replica_q, replicas, width, lsb, LOST_W, pending_add)
        model_packer.pending += pending_add
        assert model_packer.pending <= LOST_MAX
    if total_add:
        add_to_field(packer.u_lost_tmr.replica_q, replicas, LOST_TOTAL_W, 0, LOST_TOTAL_W,
                     total_add)
        model_packer.lost_out += total_add
        assert model_packer.lost_out <= LOST_TOTAL_MAX
    if checker:
        reference = packer.u_eb_pack_chk
        if pending_add:
            reference.pending_q.value = int(reference.pending_q.value) + pending_add
            reference.loss_unreported_q.value = 1
        if total_add:
            reference.total_q.value = int(reference.total_q.value) + total_add

"""eb_packer corner bench with its checker bound: the pending lost-hit count and the lost-hit
total loaded near saturation (in the design, its checker and the model alike), then a hit lost
on every channel in every cycle behind a full FIFO: both counts saturate, the status word
carries 2**26-1 and lost_count holds at 2**32-1."""

import cocotb
from cocotb.triggers import ReadWrite

from evt_builder.eb_force import add_losses
from evt_builder.eb_model import LOST_MAX, LOST_TOTAL_MAX, TYPE_STATUS, word_type
from evt_builder.tb_eb_pack import NUM_CH, TMR_CTRL, PackBench


@cocotb.test()
async def test_counts_saturate_checked(dut):
    """Counts loaded to 2**26-6 and 2**32-31 after a rising edge; FIFO full with every channel
    strobing: no word, both counts saturate; FIFO free again: a status word of 2**26-1 first,
    and lost_count at 2**32-1 throughout."""
    bench = PackBench(dut, 55)
    await bench.start()
    for _ in range(4):
        await bench.step(pick_prob=1.0, epoch_step_prob=0.0)
    await ReadWrite()
    add_losses(dut, bench.model, NUM_CH, TMR_CTRL, pending_add=LOST_MAX - 5 - bench.model.pending,
               total_add=LOST_TOTAL_MAX - 30 - bench.model.lost_out)
    every_channel = (1 << NUM_CH) - 1
    words_before = len(bench.words)
    for _ in range(4):
        await bench.step(pick_prob=1.0, full_prob=1.0, busy_mask=every_channel)
    assert len(bench.words) == words_before
    assert bench.model.pending == LOST_MAX
    for _ in range(6):
        await bench.step(pick_prob=1.0, epoch_step_prob=0.0)
    statuses = [word & LOST_MAX for word in bench.words[words_before:]
                if word_type(word) == TYPE_STATUS]
    assert statuses[:1] == [LOST_MAX], f"status counts {statuses}"
    assert int(dut.lost_count.value) == LOST_TOTAL_MAX

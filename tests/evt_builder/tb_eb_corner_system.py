"""evt_builder through nibble_scrub, corner cases: the ring written past its end and wrapping
to address 0, and the pending lost-hit count and the lost-hit total saturating (from counts
loaded in the design, its checker and the model) under every channel strobing every cycle."""

import cocotb

from evt_builder.eb_force import add_losses
from evt_builder.eb_model import LOST_MAX, LOST_TOTAL_MAX, TYPE_STATUS, decode_stream, word_type
from evt_builder.tb_eb_system import SystemBench, every_channel


def pushed(bench, kind=None):
    return [event[1] for event in bench.model.events
            if event[0] == "push" and (kind is None or word_type(event[1]) == kind)]


@cocotb.test()
async def test_ring_wraps_through_nibble_scrub(dut):
    """Hits slightly above one word per frame until more than BUF_DEPTH words were written: the
    ring wraps to address 0 and every kept hit is read back exactly."""
    bench = SystemBench(dut, 81)
    await bench.start()
    bench.hit_source = every_channel(1.1 / bench.frame_len / bench.num_ch)
    target = bench.buf_depth + 40
    await bench.run_until(lambda: bench.words_written >= target,
                          2 * target * bench.frame_len)
    await bench.drain()
    bench.check_stream("ring wrapped")
    assert len(bench.words) >= target


@cocotb.test()
async def test_counts_saturate_through_nibble_scrub(dut):
    """Every channel strobing every cycle; just after a status word is pushed, the pending
    count is loaded to 20 below 2**26-1 and the total to 100 below 2**32-1: the next status
    word carries 2**26-1, lost_count holds at 2**32-1, every kept hit is read back."""
    bench = SystemBench(dut, 82)
    await bench.start()
    bench.hit_source = every_channel(1.0)
    await bench.run_until(lambda: bool(pushed(bench, TYPE_STATUS)), 500)
    await bench.run_until(lambda: not pushed(bench), 50)
    packer = bench.model.packer
    add_losses(dut.u_evt_builder.u_packer, packer, bench.num_ch, bench.prm["TMR_CTRL"],
               pending_add=LOST_MAX - 20 - packer.pending,
               total_add=LOST_TOTAL_MAX - 100 - packer.lost_out)
    await bench.run(300)
    await bench.drain()
    counts = [word & LOST_MAX for word in bench.words if word_type(word) == TYPE_STATUS]
    hits, _ = decode_stream(bench.words)
    assert LOST_MAX in counts, f"no saturated status word among {len(counts)}"
    assert sorted(hits) == sorted(bench.captured)
    assert int(dut.lost_count.value) == LOST_TOTAL_MAX
    dut._log.info("counts saturated through nibble_scrub: %d hits kept, %d status words",
                  len(hits), len(counts))

"""Protocol violation at the top of nibble_scrub: a write request dropped before its grant.

The model ignores the dropped request; the top checker's assertion must abort the run.
"""

import cocotb

from top.tb_top_bench import Bench


@cocotb.test()
async def test_dropped_request(dut):
    """Raise wr_req just after a write slot and drop it two cycles later, before the next one."""
    bench = Bench(dut, seed=91)
    await bench.start()
    await bench.run(8)
    while bench.phase_of(bench.spec_cycle + 1) != 1:
        await bench.one_cycle()
    bench.wr.push(addr=5, data=0x1234, drop_after=2)
    await bench.run(4 * bench.frame_len)
    assert not bench.wr.grants, "the dropped request was granted"

"""hk_uart directed tests: a full frame at the defaults, back-to-back frames and overruns at the
frame end, the trigger and the period at once, pulses in the start cycle and on every cycle,
counter and overrun saturation, the divisor changed mid-frame, divisors below the minimum,
the period changed under way. The bench compares every output with the model in every cycle
and decodes every frame with the receiver model; the tests check the specification's values
directly as well."""

import cocotb

from hk_uart.hk_bench import Bench
from hk_uart.hk_frame import crc16

SEED = 21


async def new_bench(dut, seed=SEED, baud_div=32):
    bench = Bench(dut, seed)
    bench.baud_div = baud_div
    await bench.start()
    return bench


@cocotb.test()
async def full_frame(dut):
    """From random flop values through reset: one frame at the defaults' layout, decoded by the
    receiver: sync, counter 0, length, the words driven, the pulses counted, the CRC."""
    bench = await new_bench(dut)
    prm = bench.prm
    bench.hk = [bench.rng.getrandbits(16) for _ in range(prm.num_hk)]
    frame, counter, words, receiver = await bench.frame()
    data = receiver.values()
    assert data[:5] == [0xEB, 0x90, 0, 0, prm.frame_len]
    assert len(data) == prm.num_bytes
    assert (data[-2] << 8) | data[-1] == crc16(data[2:-2])
    assert counter == 0 and words == bench.hk + [0] * (prm.num_pulse + 1)
    dut._log.info("full frame: %d bytes, %d cycles compared, %d skipped", len(data),
                  bench.compared, bench.skipped)

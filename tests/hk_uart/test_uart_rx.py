"""The bench's UART receiver model against a reference transmitter in Python: every character
format, fractional bit lengths, back-to-back and spaced characters, and the line faults it must
report (a wrong parity or stop bit, a short start pulse, a glitch, an unknown level)."""

import binascii
import random

import pytest

from hk_uart.uart_rx import (LineFormat, UartReceiver, accumulator_lengths, line_levels)

FORMATS = [LineFormat(parity, stop) for parity in ("none", "even", "odd") for stop in (1, 2)]
CLOCK_HZ = 50_000_000


def receive(levels, line_format, bit_cycles):
    receiver = UartReceiver(line_format, bit_cycles)
    for cycle, level in enumerate(levels):
        receiver.sample(cycle, level)
    return receiver


def test_crc_hqx_is_ccitt_false():
    """binascii.crc_hqx with 0xFFFF as its start value is CRC-16/CCITT-FALSE (polynomial 0x1021,
    no reflection, no final XOR): the catalogue's check value of "123456789" is 0x29B1."""
    assert binascii.crc_hqx(b"123456789", 0xFFFF) == 0x29B1
    assert binascii.crc_hqx(b"", 0xFFFF) == 0xFFFF


@pytest.mark.parametrize("line_format", FORMATS, ids=str)
def test_every_format_every_value(line_format):
    values = list(range(256))
    levels = line_levels(values, line_format, iter(lambda: 16, None))
    receiver = receive(levels, line_format, 16)
    assert receiver.values() == values
    assert receiver.all_errors() == []
    assert not receiver.busy
    assert set(receiver.bit_lengths()) == {16}
    assert receiver.measured_bit_cycles() == pytest.approx(16)
    assert receiver.gaps() == [0] * 255


@pytest.mark.parametrize("baud", [9_600, 57_600, 115_200, 230_400])
def test_fractional_bit_lengths(baud):
    """A fractional accumulator's bits (each one cycle longer now and then) decode at the
    nominal rate and measure the accumulator's mean length; the 0x55 pattern puts a transition
    at every bit boundary, so every bit is measured."""
    sixteenths = round(16 * CLOCK_HZ / baud)
    line_format = LineFormat("none", 1)
    values = [0x55] * 40
    levels = line_levels(values, line_format, accumulator_lengths(sixteenths))
    receiver = receive(levels, line_format, CLOCK_HZ / baud)
    assert receiver.values() == values and receiver.all_errors() == []
    lengths = receiver.bit_lengths()
    assert len(lengths) == len(values) * line_format.bits_per_char - 1
    assert max(lengths) - min(lengths) <= 1
    assert receiver.measured_bit_cycles() == pytest.approx(sixteenths / 16, abs=0.01)


def test_spaced_characters_and_runs():
    line_format = LineFormat("odd", 1)
    values = [0x00, 0xFF, 0xA5, 0x3C]
    levels = line_levels(values, line_format, iter(lambda: 20, None), gap=37)
    receiver = receive(levels, line_format, 20)
    assert receiver.values() == values and receiver.all_errors() == []
    assert receiver.gaps() == [37] * 3
    assert receiver.measured_bit_cycles() == pytest.approx(20)


def test_slow_line_is_measured_slow():
    """Bits 1 % longer than nominal decode and measure 1 % long."""
    line_format = LineFormat()
    levels = line_levels([0x55] * 10, line_format, iter(lambda: 101, None))
    receiver = receive(levels, line_format, 100)
    assert receiver.all_errors() == []
    assert receiver.measured_bit_cycles() == pytest.approx(101, abs=0.05)


def flip(levels, begin, end):
    return levels[:begin] + [1 - level for level in levels[begin:end]] + levels[end:]


def test_parity_error():
    line_format = LineFormat("even", 1)
    levels = line_levels([0x01], line_format, iter(lambda: 10, None))
    parity_bit = 3 + 10 * 9                 # idle, start, 8 data bits
    receiver = receive(flip(levels, parity_bit, parity_bit + 10), line_format, 10)
    assert any("parity" in error for error in receiver.all_errors())
    odd = receive(levels, LineFormat("odd", 1), 10)
    assert any("parity" in error for error in odd.all_errors())


def test_stop_bit_errors():
    """A second stop bit missing (the next start bit comes one bit early) and a low first stop
    bit are both framing errors."""
    one_stop = line_levels([0x12, 0x34], LineFormat("none", 1), iter(lambda: 10, None))
    receiver = receive(one_stop, LineFormat("none", 2), 10)
    assert any("stop bit 2" in error for error in receiver.all_errors())
    line_format = LineFormat("none", 1)
    levels = line_levels([0x12], line_format, iter(lambda: 10, None))
    stop = 3 + 10 * 9
    receiver = receive(flip(levels, stop, stop + 10), line_format, 10)
    assert any("stop bit 1" in error for error in receiver.all_errors())


def test_short_start_and_glitch():
    line_format = LineFormat()
    levels = [1] * 5 + [0] * 3 + [1] * 200
    receiver = receive(levels, line_format, 10)
    assert any("start bit" in error for error in receiver.all_errors())
    levels = line_levels([0x00], line_format, iter(lambda: 10, None))
    receiver = receive(flip(levels, 3 + 45, 3 + 46), line_format, 10)
    assert any("off a bit boundary" in error for error in receiver.all_errors())


def test_unknown_level_is_an_error():
    line_format = LineFormat()
    levels = line_levels([0x5A], line_format, iter(lambda: 10, None))
    levels[3 + 25] = None
    receiver = receive(levels, line_format, 10)
    assert any("unknown" in error for error in receiver.all_errors())
    assert len(receiver.characters) == 1


def test_random_traffic():
    rng = random.Random(7)
    for line_format in FORMATS:
        values = [rng.getrandbits(8) for _ in range(50)]
        lengths = iter(lambda: rng.choice([33, 34]), None)
        levels = line_levels(values, line_format, lengths, gap=rng.randrange(3))
        receiver = receive(levels, line_format, 33.5)
        assert receiver.values() == values and receiver.all_errors() == []


def test_replay_equals_sampling():
    """A line given by its changes decodes and measures as the same line sampled in every
    cycle."""
    rng = random.Random(11)
    line_format = LineFormat("even", 2)
    values = [rng.getrandbits(8) for _ in range(30)]
    levels = line_levels(values, line_format, accumulator_lengths(16 * 37 + 5), gap=2)
    levels[400] = 1 - levels[400]
    sampled = receive(levels, line_format, 37 + 5 / 16)
    changes = [(cycle, level) for cycle, level in enumerate(levels)
               if cycle == 0 or level != levels[cycle - 1]]
    replayed = UartReceiver(line_format, 37 + 5 / 16)
    replayed.replay(changes, len(levels))
    assert replayed.values() == sampled.values()
    assert replayed.all_errors() == sampled.all_errors() != []
    assert replayed.bit_lengths() == sampled.bit_lengths()

"""hk_uart frame bytes, built and parsed independently of the design: sync 0xEB 0x90, the 16-bit
frame counter, the length byte, the sampled 16-bit words big-endian, and the CRC-16/CCITT-FALSE
of everything after the sync, high byte first, computed with binascii.crc_hqx."""

import binascii

SYNC = bytes([0xEB, 0x90])
CRC_INIT = 0xFFFF
WORD_MASK = 0xFFFF


def crc16(data):
    """CRC-16/CCITT-FALSE: polynomial 0x1021, initial value 0xFFFF, no reflection, no final
    XOR."""
    return binascii.crc_hqx(bytes(data), CRC_INIT)


def build_frame(counter, length, words):
    """The bytes of one frame."""
    body = bytearray([(counter >> 8) & 0xFF, counter & 0xFF, length & 0xFF])
    for word in words:
        assert 0 <= word <= WORD_MASK, word
        body += bytes([word >> 8, word & 0xFF])
    crc = crc16(body)
    return bytes(SYNC + body + bytes([crc >> 8, crc & 0xFF]))


class FrameError(AssertionError):
    pass


def parse_frame(data, num_words):
    """(counter, length byte, words) of one frame's bytes; raises FrameError on a wrong sync,
    size or CRC."""
    data = bytes(data)
    size = len(SYNC) + 3 + 2 * num_words + 2
    if len(data) != size:
        raise FrameError(f"frame of {len(data)} bytes, {size} expected")
    if data[:2] != SYNC:
        raise FrameError(f"sync {data[:2].hex()}, expected {SYNC.hex()}")
    body, crc = data[2:-2], (data[-2] << 8) | data[-1]
    if crc16(body) != crc:
        raise FrameError(f"CRC {crc:#06x} sent, {crc16(body):#06x} computed over {body.hex()}")
    counter = (body[0] << 8) | body[1]
    words = [(body[3 + 2 * index] << 8) | body[4 + 2 * index] for index in range(num_words)]
    return counter, body[2], words


def split_frames(values, num_words):
    """Cuts a received byte stream into frames of the given word count, each beginning with the
    sync; raises FrameError on bytes that do not start a frame or a frame cut short."""
    size = len(SYNC) + 3 + 2 * num_words + 2
    frames = []
    position = 0
    while position < len(values):
        chunk = bytes(values[position:position + size])
        if chunk[:2] != SYNC[:len(chunk[:2])] or len(chunk) < size:
            raise FrameError(f"bytes {chunk.hex()} at {position} do not start a whole frame")
        frames.append(parse_frame(chunk, num_words))
        position += size
    return frames

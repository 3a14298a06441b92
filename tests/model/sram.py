"""Behavioural single-port synchronous SRAM standing in for the event-buffer macro.

One access per clock edge; read data appears in the cycle after the read command was on the pins.
Stored bits can be flipped at a chosen cycle to model single-event upsets.
"""

import random


class Sram:
    """DEPTH words of CODE_W bits.

    init="codewords" fills every word with a valid codeword of random data (encode_fn needed);
    init="raw" fills it with random bits, as after power-up.
    """

    def __init__(self, depth, code_w, seed, init="codewords", encode_fn=None, data_w=None):
        self.depth = depth
        self.code_w = code_w
        self.mask = (1 << code_w) - 1
        self.rng = random.Random(seed)
        if init == "codewords":
            self.words = [encode_fn(self.rng.getrandbits(data_w)) for _ in range(depth)]
        elif init == "raw":
            self.words = [self.rng.getrandbits(code_w) for _ in range(depth)]
        else:
            raise ValueError(f"unknown SRAM init {init!r}")
        self.rdata = self.rng.getrandbits(code_w)
        self.flips = {}
        self.accesses = []
        self.bad_accesses = []

    def flip_at(self, cycle, addr, bits):
        """Flip the stored bits listed in bits of word addr at the start of cycle (before its access)."""
        mask = 0
        for bit in bits:
            if not 0 <= bit < self.code_w:
                raise ValueError(f"bit {bit} outside the codeword")
            mask |= 1 << bit
        self.flips.setdefault(cycle, []).append((addr, mask))

    def flip_now(self, addr, bits):
        for bit in bits:
            self.words[addr] ^= 1 << bit

    def clock(self, cycle, mem_en, mem_we, mem_addr, mem_wdata):
        """Apply the flips due in cycle, then the access on the pins in cycle.

        Returns mem_rdata for cycle + 1: the word read, or random bits when no read was made.
        """
        for addr, mask in self.flips.pop(cycle, []):
            self.words[addr] ^= mask
        if not mem_en:
            self.rdata = self.rng.getrandbits(self.code_w)
            return self.rdata
        if not 0 <= mem_addr < self.depth:
            self.bad_accesses.append((cycle, mem_we, mem_addr))
            self.rdata = self.rng.getrandbits(self.code_w)
            return self.rdata
        self.accesses.append((cycle, bool(mem_we), mem_addr))
        if mem_we:
            self.words[mem_addr] = mem_wdata & self.mask
            self.rdata = self.rng.getrandbits(self.code_w)
        else:
            self.rdata = self.words[mem_addr]
        return self.rdata

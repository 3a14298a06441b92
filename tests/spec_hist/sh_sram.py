"""Behavioural 1R1W synchronous SRAM standing in for one bin-memory bank of spec_hist.

One read port and one write port, each at most one access per clock edge; the read data of a
read command appears in the next cycle. Stored bits can be flipped at a chosen cycle and word
(single and double bit upsets) to model single-event upsets.
"""

import random

# What a read returns when the write port writes the same word at the same edge.
COLLISION_OLD = "old"       # the word before the write (read-first macro)
COLLISION_NEW = "new"       # the word being written (write-through)
COLLISION_RANDOM = "random"  # random bits: the bench then fails if the design uses them


class Sram1r1w:
    """DEPTH words of CODE_W bits with one read and one write port.

    init: "raw" fills every word with random bits, as after power-up; "codewords" with a valid
    codeword of random data (encode_fn and data_w needed); "zero" with all zeros.
    """

    def __init__(self, depth, code_w, seed, init="raw", encode_fn=None, data_w=None,
                 collision=COLLISION_OLD, name="bank"):
        self.depth = depth
        self.code_w = code_w
        self.mask = (1 << code_w) - 1
        self.rng = random.Random(seed)
        self.name = name
        self.collision = collision
        if init == "raw":
            self.words = [self.rng.getrandbits(code_w) for _ in range(depth)]
        elif init == "codewords":
            self.words = [encode_fn(self.rng.getrandbits(data_w)) for _ in range(depth)]
        elif init == "zero":
            self.words = [0] * depth
        else:
            raise ValueError(f"unknown SRAM init {init!r}")
        self.rdata = self.rng.getrandbits(code_w)
        self.flips = {}
        self.reads = 0
        self.writes = 0
        self.collisions = []
        self.bad_accesses = []
        self.write_log = []          # (cycle, addr, word) of every write, if log_writes
        self.log_writes = False
        self.upsets_done = []        # (cycle, addr, mask) of every flip applied

    @staticmethod
    def mask_of(bits, code_w):
        mask = 0
        for bit in bits:
            if not 0 <= bit < code_w:
                raise ValueError(f"bit {bit} outside the {code_w}-bit codeword")
            if mask >> bit & 1:
                raise ValueError(f"bit {bit} named twice")
            mask |= 1 << bit
        return mask

    def flip_at(self, cycle, addr, bits):
        """Flip the listed stored bits of word addr at the start of cycle, before its accesses."""
        if not 0 <= addr < self.depth:
            raise ValueError(f"address {addr} outside the bank")
        self.flips.setdefault(cycle, []).append((addr, self.mask_of(bits, self.code_w)))

    def flip_now(self, addr, bits):
        self.words[addr] ^= self.mask_of(bits, self.code_w)

    def flip_now_mask(self, addr, mask):
        self.words[addr] ^= mask
        self.upsets_done.append((None, addr, mask))

    def pending_flips(self):
        return sum(len(flips) for flips in self.flips.values())

    def clock(self, cycle, rd_en, rd_addr, wr_en, wr_addr, wr_data):
        """Apply the flips due in cycle, then the read and write on the pins in cycle.

        Returns the read data for cycle + 1: the word read, or random bits when no read was
        made (so that a design that uses read data it did not ask for fails)."""
        for addr, mask in self.flips.pop(cycle, []):
            self.words[addr] ^= mask
            self.upsets_done.append((cycle, addr, mask))
        rdata = self.rng.getrandbits(self.code_w)
        if rd_en:
            if 0 <= rd_addr < self.depth:
                self.reads += 1
                rdata = self.words[rd_addr]
                if wr_en and wr_addr == rd_addr:
                    self.collisions.append((cycle, rd_addr))
                    if self.collision == COLLISION_NEW:
                        rdata = wr_data & self.mask
                    elif self.collision == COLLISION_RANDOM:
                        rdata = self.rng.getrandbits(self.code_w)
            else:
                self.bad_accesses.append((cycle, "read", rd_addr))
        if wr_en:
            if 0 <= wr_addr < self.depth:
                self.writes += 1
                self.words[wr_addr] = wr_data & self.mask
                if self.log_writes:
                    self.write_log.append((cycle, wr_addr, wr_data & self.mask))
            else:
                self.bad_accesses.append((cycle, "write", wr_addr))
        self.rdata = rdata
        return rdata

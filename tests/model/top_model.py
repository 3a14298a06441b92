"""Cycle-by-cycle reference model of nibble_scrub, written from the specification.

One call of cycle() is one clock cycle: it takes that cycle's inputs (rst_n included) and the
mem_rdata on the pins, returns every output of that cycle and moves to the next cycle. It covers
the memory initialization sweep, the corrected-bit index and syndrome on the reports and the
three saturating error counters as well.

A call with rst_n low is a cycle in which reset is asserted: rst_n falls at some time after the
edge that starts it (or was already low at that edge), and the outputs returned are those after
the assertion. mem_addr and mem_wdata come from registers without reset: in the cycle in which
rst_n falls they still show what the edge that started it loaded; the next edge, in reset, loads
an address of 0 (nothing issues in reset) and mem_wdata holds. The model starts in reset after the
first edge, which a power-up reset must span; before that edge mem_addr is unknown
(power_up_outputs()).
"""

from collections import namedtuple

from model import hsiao
from model.wb_queue import WbQueue

READ_LAT = 5
WB_QUEUE_DEPTH = 2
PHASE_WRITE = 0
PHASE_READ = 1
PHASE_SCRUB = 2
PHASE_WRITEBACK = 3

Token = namedtuple("Token", "valid src_scrub addr_err wb_ok addr")
# The stage-M token of a cycle after a slot in which no read issued: all zero.
NO_TOKEN = Token(False, False, False, False, 0)

# Outputs in the order the bench samples them.
OUTPUTS = (
    "wr_gnt", "wr_addr_err", "rd_gnt", "rd_data", "rd_valid", "rd_corrected",
    "rd_uncorrectable", "rd_addr_err", "mem_en", "mem_we", "mem_addr", "mem_wdata",
    "corr_pulse", "corr_addr", "uncorr_pulse", "uncorr_addr", "err_from_scrub",
    "sweep_done", "tmr_err", "wb_drop", "init_busy", "init_done", "corr_bit",
    "uncorr_syndrome", "corr_count", "uncorr_count", "upset_count",
)
COUNTERS = (("corr_count", "corr_pulse"), ("uncorr_count", "uncorr_pulse"),
            ("upset_count", "tmr_err"))
# Unprotected report registers and counters (specification, "Triple modular redundancy"), each
# the output of the same name; "init_done_delay" is init_done's one-cycle delay register.
UNPROTECTED = (
    "corr_pulse", "corr_addr", "corr_bit", "uncorr_pulse", "uncorr_addr", "uncorr_syndrome",
    "err_from_scrub", "sweep_done", "tmr_err", "wb_drop", "init_done", "init_done_delay",
    "corr_count", "uncorr_count", "upset_count",
)


class TopModel:
    """State of every register of the block that an output depends on."""

    def __init__(self, data_w=32, depth=4096, addr_w=12, frame_len=4, tmr_ctrl=1, init_data=0,
                 count_w=16):
        if frame_len < 4:
            raise ValueError("FRAME_LEN must be 4 or more")
        if not 2 <= depth <= 2 ** addr_w:
            raise ValueError("DEPTH must be 2 to 2**ADDR_W")
        self.data_w = data_w
        self.depth = depth
        self.addr_w = addr_w
        self.frame_len = frame_len
        self.tmr_ctrl = tmr_ctrl
        if not 1 <= count_w <= 32:
            raise ValueError("COUNT_W must be 1 to 32")
        if not 0 <= init_data < 2 ** data_w:
            raise ValueError("INIT_DATA must fit in DATA_W bits")
        self.check_w = hsiao.check_width(data_w)
        self.code_w = data_w + self.check_w
        self.count_max = 2 ** count_w - 1
        self.init_codeword = hsiao.encode(init_data, data_w)
        self.queue = WbQueue(WB_QUEUE_DEPTH)
        self.events = []
        self.reset()

    # ------------------------------------------------------------------ state
    def reset(self):
        """Asynchronous reset: control state and output registers cleared."""
        self.phase = self.frame_len - 1
        self.cycle_no = None            # spec cycle number; None until the first cycle 0
        self.ptr = 0
        self.init_busy = False          # the initialization flag
        self.init_last_q = False        # init_done's one-cycle delay register
        self.m_en = False
        self.m_we = False
        # The address and write data registers have no reset: both hold at the assertion. The
        # model starts after the first edge of a power-up reset, which loaded an address of 0.
        self.m_addr = getattr(self, "m_addr", 0)
        self.m_wdata = getattr(self, "m_wdata", 0)
        self.tok_m = NO_TOKEN
        self.tok_d = NO_TOKEN
        self.tok_c = NO_TOKEN
        self.tok_s = NO_TOKEN
        self.cw_c = getattr(self, "cw_c", 0)
        self.cw_s = getattr(self, "cw_s", 0)
        self.snoop_valid = False
        self.snoop_addr = 0
        self.queue.reset()
        self.out = {
            "wr_addr_err": 0, "rd_data": 0, "rd_valid": 0, "rd_corrected": 0,
            "rd_uncorrectable": 0, "rd_addr_err": 0, "corr_pulse": 0, "corr_addr": 0,
            "uncorr_pulse": 0, "uncorr_addr": 0, "err_from_scrub": 0, "sweep_done": 0,
            "tmr_err": 0, "wb_drop": 0, "init_done": 0, "corr_bit": 0, "uncorr_syndrome": 0,
            "corr_count": 0, "uncorr_count": 0, "upset_count": 0,
        }
        self.in_reset = True

    def power_up_outputs(self):
        """Outputs at power-up with rst_n low, before the first clock edge: the asynchronous
        reset has cleared every reset register, mem_addr and mem_wdata (no reset) are unknown
        (None), as is rd_data, which only a response loads; no grant, since the slot strobes
        are cleared."""
        outs = dict(self._outputs(0, 0))
        outs.update(mem_addr=None, mem_wdata=None, rd_data=None)
        return outs

    def encode(self, data):
        return hsiao.encode(data, self.data_w)

    def upset(self, register, bit):
        """One upset in an unprotected register: its bit flips just after the edge that starts
        the next call of cycle(), and the register goes on from the flipped value."""
        if register not in UNPROTECTED:
            raise ValueError(f"{register} is not an unprotected register")
        if register == "init_done_delay":
            if bit != 0:
                raise ValueError("init_done's delay register has one bit")
            self.init_last_q = not self.init_last_q
        else:
            self.out[register] ^= 1 << bit

    def _outputs(self, wr_req, rd_req):
        outs = dict(self.out)
        outs["wr_gnt"] = int(bool(wr_req) and self.phase == PHASE_WRITE)
        outs["rd_gnt"] = int(bool(rd_req) and self.phase == PHASE_READ)
        outs["mem_en"] = int(self.m_en)
        outs["mem_we"] = int(self.m_we)
        outs["mem_addr"] = self.m_addr
        outs["mem_wdata"] = self.m_wdata
        outs["init_busy"] = int(self.init_busy)
        return outs

    def _snoop_clear(self, token):
        if self.snoop_valid and token.valid and token.addr == self.snoop_addr:
            return token._replace(wb_ok=False)
        return token

    # ------------------------------------------------------------------ one cycle
    def cycle(self, rst_n, wr_req=0, wr_addr=0, wr_data=0, wr_inject=0, rd_req=0, rd_addr=0,
              scrub_en=0, init_req=0, count_clr=0, mem_rdata=0, upset=False):
        """Outputs of this cycle; then the registers take their values for the next cycle.

        upset: one replica of a protected register differs from the others in this cycle.
        """
        init_busy = self.init_busy
        if not rst_n:
            self.reset()
            outs = self._outputs(0, 0)
            # The edge that ends a reset cycle samples rst_n low: nothing issues, so the address
            # register loads 0; the write data holds.
            self.m_addr = 0
            return outs
        outs = self._outputs(wr_req, rd_req)
        if self.in_reset:
            self.in_reset = False
        phase = self.phase
        cyc = self.cycle_no
        depth = self.depth

        # Write port: grant, range check, encode and inject, snoop for the next cycle.
        wr_gnt = outs["wr_gnt"]
        wr_in_range = wr_addr < depth
        wr_cmd = (wr_gnt and wr_in_range, True, wr_addr,
                  (self.encode(wr_data) ^ wr_inject) & ((1 << self.code_w) - 1))

        # Read port: grant, range check, token.
        rd_gnt = outs["rd_gnt"]
        rd_in_range = rd_addr < depth
        rd_cmd = (rd_gnt and rd_in_range, False, rd_addr, 0)
        # A read granted while an initialization runs never writes its correction back, even
        # when its result leaves stage S after init_busy has fallen: wb_ok low from the grant.
        rd_token = Token(bool(rd_gnt), False, not rd_in_range, not init_busy, rd_addr)

        # Scrub read of the sweep pointer; none while an initialization runs.
        scrub_issue = phase == PHASE_SCRUB and bool(scrub_en) and not init_busy
        scrub_cmd = (scrub_issue, False, self.ptr, 0)
        scrub_token = Token(scrub_issue, True, False, True, self.ptr)

        # Initialization flag and pointer: the first matching row of "Flag and pointer".
        init_write = init_busy and phase == PHASE_WRITEBACK
        init_last = init_write and self.ptr >= depth - 1
        next_busy = init_busy
        next_ptr = self.ptr
        if not init_busy and init_req:
            next_busy, next_ptr = True, 0
            self.events.append(("init_start", cyc))
        elif init_write:
            self.events.append(("init_write", cyc, self.ptr))
            if init_last:
                next_busy, next_ptr = False, 0
            else:
                next_ptr = self.ptr + 1
        elif scrub_issue:
            next_ptr = 0 if self.ptr >= depth - 1 else self.ptr + 1

        # Result leaving stage S, with a same-cycle snoop clearing its wb_ok.
        tok_s = self._snoop_clear(self.tok_s)
        status, data, codeword, syndrome = None, 0, 0, 0
        if tok_s.valid and not tok_s.addr_err:
            status, data, codeword = hsiao.decode(self.cw_s, self.data_w)
            syndrome = hsiao.syndrome(self.cw_s, self.data_w)

        # Write-back queue: kill, issue, enqueue; while an initialization runs it issues and takes
        # nothing and ends every cycle empty.
        enqueue = None
        if status == hsiao.CORRECTED and tok_s.wb_ok:
            enqueue = (tok_s.addr, codeword)
        snoop = self.snoop_addr if self.snoop_valid else None
        if init_busy:
            for entry in self.queue.entries:
                self.events.append(("flush", cyc, entry[0]))
            self.queue.reset()
            enqueue = None
            issued, dropped = None, False
        else:
            issued, dropped = self.queue.step(snoop, phase == PHASE_WRITEBACK, enqueue)
        if enqueue is not None and not dropped:
            self.events.append(("enqueue", cyc, tok_s.addr, codeword))
        if dropped:
            self.events.append(("drop", cyc, tok_s.addr))
        if issued is not None:
            wb_cmd = (True, True, issued[0], issued[1])
            self.events.append(("writeback_issue", cyc, issued[0], issued[1]))
        elif init_write:
            wb_cmd = (True, True, self.ptr, self.init_codeword)
        else:
            wb_cmd = (False, True, 0, 0)

        # Memory command register: one source per slot.
        cmd = None
        token_m = NO_TOKEN
        if phase == PHASE_WRITE:
            cmd = wr_cmd
        elif phase == PHASE_READ:
            cmd = rd_cmd
            token_m = rd_token
        elif phase == PHASE_SCRUB:
            cmd = scrub_cmd
            token_m = scrub_token
        elif phase == PHASE_WRITEBACK:
            cmd = wb_cmd
        # The address loads only with an issued command and is zero otherwise, whatever the
        # slot's source drives (a client's address lines, the sweep pointer, an address at or
        # above DEPTH); the write data loads only with an issued write. The stage-M token is
        # all zero unless a read issues.
        if cmd is not None and cmd[0]:
            next_m = (True, cmd[1], cmd[2], cmd[3] if cmd[1] else self.m_wdata)
        else:
            next_m = (False, False, 0, self.m_wdata)
        if not token_m.valid:
            token_m = NO_TOKEN

        # Pipeline stages D, C, S with the snoop clear.
        next_tok_d = self.tok_m
        next_tok_c = self._snoop_clear(self.tok_d)
        next_cw_c = self.cw_c
        if self.tok_d.valid and not self.tok_d.addr_err:
            next_cw_c = mem_rdata & ((1 << self.code_w) - 1)
        next_tok_s = self._snoop_clear(self.tok_c)
        next_cw_s = self.cw_s
        if self.tok_c.valid and not self.tok_c.addr_err:
            next_cw_s = self.cw_c

        # Output and report registers, loaded from the result leaving S.
        out = self.out
        if tok_s.valid and not tok_s.src_scrub:
            out["rd_valid"] = 1
            out["rd_data"] = data if not tok_s.addr_err else 0
            out["rd_corrected"] = int(status == hsiao.CORRECTED)
            out["rd_uncorrectable"] = int(status == hsiao.UNCORRECTABLE)
            out["rd_addr_err"] = int(tok_s.addr_err)
        else:
            out["rd_valid"] = 0
        corr = status == hsiao.CORRECTED
        uncorr = status == hsiao.UNCORRECTABLE
        out["corr_pulse"] = int(corr)
        out["uncorr_pulse"] = int(uncorr)
        if corr:
            out["corr_addr"] = tok_s.addr
            out["corr_bit"] = (codeword ^ (self.cw_s & ((1 << self.code_w) - 1))).bit_length() - 1
        if uncorr:
            out["uncorr_addr"] = tok_s.addr
            out["uncorr_syndrome"] = syndrome
        if corr or uncorr:
            out["err_from_scrub"] = int(tok_s.src_scrub)
            self.events.append(("corr" if corr else "uncorr", cyc, tok_s.addr,
                                bool(tok_s.src_scrub)))
        out["sweep_done"] = int(tok_s.valid and tok_s.src_scrub and tok_s.addr == depth - 1)
        out["wb_drop"] = int(dropped)
        out["wr_addr_err"] = int(bool(wr_gnt) and not wr_in_range)
        out["tmr_err"] = int(bool(upset) and self.tmr_ctrl != 0)
        # init_done two cycles after the write-back slot of the last initialization write.
        out["init_done"] = int(self.init_last_q)
        self.init_last_q = init_last
        if init_last:
            self.events.append(("init_last", cyc))
        # Counters load with their pulse; count_clr restarts them from this edge's pulse.
        for counter, pulse in COUNTERS:
            if count_clr:
                out[counter] = out[pulse]
            elif out[counter] != self.count_max:
                out[counter] += out[pulse]

        # Commit.
        self.snoop_valid = bool(wr_gnt) and wr_in_range
        self.snoop_addr = wr_addr if self.snoop_valid else self.snoop_addr
        self.m_en, self.m_we, self.m_addr, self.m_wdata = next_m
        self.tok_m = token_m
        self.tok_d, self.tok_c, self.tok_s = next_tok_d, next_tok_c, next_tok_s
        self.cw_c, self.cw_s = next_cw_c, next_cw_s
        self.ptr = next_ptr
        self.init_busy = next_busy
        self.phase = (phase + 1) % self.frame_len
        self.cycle_no = 0 if cyc is None else cyc + 1
        return outs

==========================================
nibble-scrub: SEC-DED scrubbing engine
==========================================

.. contents::
   :local:
   :depth: 1

Overview
========

nibble-scrub sits between two clients, an event writer and a readout reader,
and one external single-port synchronous SRAM of ``DEPTH`` words of
``CODE_W`` bits. It stores every word with a Hsiao SEC-DED code, corrects
single-bit upsets on read, sweeps the whole memory in the background, writes
corrections back, and keeps its own control state in triple modular
redundancy (TMR). Every memory access happens in a fixed slot of a fixed
frame, so no correction, scrub or upset ever moves a client's timing.
An initialization sweep writes a known codeword to every word after
power-up; every report carries the corrected bit or the syndrome, and three
saturating counters total the corrections, uncorrectable words and upsets.

::

   wr_req/addr/data/inject                scrub_en, init_req
        |                                           |
   +----v-------+    write cmd      +-------------+ | +----------------+
   | ns_wr_port |------------------>|             | +>| ns_slot_sched  |
   |  encode    |--snoop_m--+       | ns_mem_port |<--|  TMR frame     |
   +------------+           |       |  command    |   |  TMR sweep ptr |
        wr_gnt, wr_addr_err |       |  register M |   |  TMR init flag |--> init_busy
   +------------+  read cmd |       |  + token M  |   +----------------+
   | ns_rd_port |--+token---|------>|             |--> mem_en, mem_we,
   |  rd_* regs |<----+     |       +------+------+    mem_addr, mem_wdata
   +------------+     |     |  token_m     |                 mem_rdata
        rd_gnt        |     |       +------v---------------------v----+
                      |     +------>| ns_ecc_pipe  D -> C -> S        |
   +---------------+  |     |       |  tokens ride along, snoop clear |
   | ns_scrub_ctrl |<-+-----+       +-----------------+---------------+
   |  scrub read   |--scrub cmd+token, write-back cmd,
   |  wb queue     |  initialization write cmd-------->(ns_mem_port)
   |  init write   |<--------- result_s (combinational from S) --------+
   +-------+-------+                                                   |
           | sweep_done_s, wb_drop_s                                   |
   +-------v--------+                                                  |
   | ns_err_report  |<-------------------------------------------------+
   |  counters      |<-- count_clr, init_last_g (from ns_slot_sched)
   +----------------+--> corr_*, uncorr_*, err_from_scrub, sweep_done,
                         tmr_err, wb_drop, init_done, *_count

One clock, ``clk``. One reset, ``rst_n``, active low, asserted
asynchronously; its deassertion must be synchronous to ``clk``. The system's
reset controller provides that: the block holds no reset synchronizer, so
that no single upset in a synchronizer flop can reset it. The SRAM macro is
outside the block.

Reference: Hsiao, "A Class of Optimal Minimum Odd-weight-column SEC-DED
Codes", IBM Journal of Research and Development, 1970, as cited for EDAC in
"A Portable, Compact, and Fault-Tolerant Processor for Spaceflight
Applications", section 4.2; TMR as in section 4.1 of the same paper.

Parameters
==========

==============  =======  ======================================================
name            default  rule
==============  =======  ======================================================
``DATA_W``      32       8 to 64
``DEPTH``       4096     2 to ``2**ADDR_W``; need not be a power of two
``ADDR_W``      12       1 to 32
``FRAME_LEN``   4        4 or more; phases 4 and up are idle
``TMR_CTRL``    1        1: triplicated control state with voters; 0: one copy
``INIT_DATA``   0        ``DATA_W`` bits: the data an initialization writes
``COUNT_W``     16       1 to 32: width of each error counter
==============  =======  ======================================================

Derived constants (``ns_pkg``):

====================  =======  ================================================
name                  default  rule
====================  =======  ================================================
``CHECK_W``           7        smallest r with 2**(r-1) >= DATA_W + r
``CODE_W``            39       ``DATA_W + CHECK_W``
``READ_LAT``          5        grant to ``rd_valid``, fixed by the pipeline
``WB_QUEUE_DEPTH``    2        write-back queue entries
``CORR_BIT_W``        6        ``$clog2(CODE_W)``: width of ``corr_bit``
``INIT_CODEWORD``     0        ``INIT_DATA`` with its check bits, computed at
                               elaboration by ``ns_pkg::hsiao_encode``
sweep period          16,384   ``DEPTH * FRAME_LEN`` cycles (327.68 us at 50 MHz)
initialization        16,384   ``DEPTH`` write-back slots, ``DEPTH * FRAME_LEN``
                               cycles to within one frame
====================  =======  ================================================

``CHECK_W`` is 5, 6, 7 and 8 for ``DATA_W`` 8, 16, 32 and 64, and
``CORR_BIT_W`` 4, 5, 6 and 7. The check bits of all-zero data are zero, so
with the default ``INIT_DATA`` the initialization codeword is all zero. An illegal
parameter set stops elaboration with a message. With the defaults no address
can reach ``DEPTH``; the out-of-range rules are exercised by the second test
configuration (``DATA_W`` 16, ``DEPTH`` 3000, ``FRAME_LEN`` 5,
``TMR_CTRL`` 0).

The H-matrix constant function needs more constant-evaluation steps than
slang's default at ``DATA_W`` 64: every slang-based tool is run with
``--max-constexpr-steps 4000000``.

Ports
=====

All outputs come from flops except ``wr_gnt`` and ``rd_gnt`` (one AND gate
from the request and the registered slot strobe). With ``TMR_CTRL`` = 1 the
protected outputs ``mem_en``, ``mem_we``, ``mem_addr`` and ``init_busy`` come
from three flops through a majority voter. ``mem_addr`` and ``mem_wdata``
have no reset, so that both hold when ``rst_n`` is asserted (see `Reset`_).

=====================  =====  ==========  =========================================
port                   dir    width       meaning
=====================  =====  ==========  =========================================
``clk``                in     1           the one clock
``rst_n``              in     1           asynchronous assert, synchronous release
``wr_req``             in     1           write request; holds with its address and
                                          data until ``wr_gnt``
``wr_addr``            in     ADDR_W      write address
``wr_data``            in     DATA_W      write data
``wr_inject``          in     CODE_W      XOR mask applied to the stored codeword of
                                          this write; zero in normal use, lets flight
                                          software test the EDAC in orbit
``wr_gnt``             out    1           write granted (write slot only)
``wr_addr_err``        out    1           one cycle after ``wr_gnt``: the address was
                                          at or above ``DEPTH``; nothing was written
``rd_req``             in     1           read request; holds with its address until
                                          ``rd_gnt``
``rd_addr``            in     ADDR_W      read address
``rd_gnt``             out    1           read granted (read slot only)
``rd_data``            out    DATA_W      read data, valid with ``rd_valid``
``rd_valid``           out    1           exactly ``READ_LAT`` cycles after ``rd_gnt``
``rd_corrected``       out    1           a single-bit error was corrected
``rd_uncorrectable``   out    1           uncorrectable; ``rd_data`` holds the raw bits
``rd_addr_err``        out    1           address at or above ``DEPTH``; data zero
``mem_en``             out    1           SRAM enable
``mem_we``             out    1           SRAM write enable
``mem_addr``           out    ADDR_W      SRAM address, meaningful with ``mem_en``;
                                          zero in a cycle with ``mem_en`` low, but
                                          for the cycle in which ``rst_n`` falls
                                          and before the first clock edge after
                                          power-up
``mem_wdata``          out    CODE_W      SRAM write codeword, meaningful with
                                          ``mem_we``
``mem_rdata``          in     CODE_W      SRAM read codeword, one cycle after a read
``scrub_en``           in     1           background sweep on; low holds the pointer
``corr_pulse``         out    1           a word was corrected (client or scrub read)
``corr_addr``          out    ADDR_W      its address; holds until the next pulse
``uncorr_pulse``       out    1           a word was uncorrectable
``uncorr_addr``        out    ADDR_W      its address; holds until the next pulse
``err_from_scrub``     out    1           the last pulse came from a scrub read
``sweep_done``         out    1           the scrub result for ``DEPTH-1`` left the
                                          pipeline
``tmr_err``            out    1           replicas disagreed in the previous cycle
``wb_drop``            out    1           a correction found the write-back queue full
``init_req``           in     1           strobe: start an initialization; ignored
                                          while ``init_busy`` is high
``init_busy``          out    1           an initialization is running; clients wait
                                          until it falls
``init_done``          out    1           pulse: the last initialization write is in
                                          the SRAM
``corr_bit``           out    CORR_BIT_W  index of the corrected codeword bit; loaded
                                          with ``corr_addr``
``uncorr_syndrome``    out    CHECK_W     syndrome of the uncorrectable word; loaded
                                          with ``uncorr_addr``
``corr_count``         out    COUNT_W     ``corr_pulse`` cycles, saturating
``uncorr_count``       out    COUNT_W     ``uncorr_pulse`` cycles, saturating
``upset_count``        out    COUNT_W     ``tmr_err`` cycles, saturating
``count_clr``          in     1           clears the three counters
=====================  =====  ==========  =========================================

Code
====

Codeword layout on ``mem_wdata`` and ``mem_rdata``: bits ``[DATA_W-1:0]``
are the data, bits ``[CODE_W-1:DATA_W]`` the check bits; check bit k is
codeword bit ``DATA_W + k``.

The parity-check matrix H has ``CHECK_W`` rows and ``CODE_W`` columns.
Column c is a ``CHECK_W``-bit pattern whose bit k is the entry in row k; a
pattern is also read as the unsigned integer with that bit k.

Construction rule
-----------------

* Check column ``DATA_W + k`` is the unit vector with only bit k set.
* Data columns 0, 1, ... ``DATA_W-1`` are chosen in that order. Keep a row
  load per row: the number of data columns chosen so far with a 1 in that
  row (all zero at the start).
* For each data column: let w be the smallest odd weight, 3 or more, for
  which some pattern of weight w is still unused. The candidates are the
  unused patterns of weight w.
* The cost of a candidate is the sum of the row loads of its rows. Only
  candidates of the least cost are considered further.
* For each of those, work out the row loads as if it were taken, and the
  set of rows whose load would then be the smallest. Its spare count is the
  number of other candidates, of any cost, whose every 1 lies in that set of
  rows.
* Take the candidate with the largest spare count; on a tie, the smallest
  pattern. Mark it used and add it to the row loads.

All columns are distinct, odd weight and nonzero, so the code has minimum
distance four. The spare count keeps the last columns able to even out the
rows: row weights differ by at most one for every ``DATA_W`` from 8 to 64,
which is Hsiao's balance criterion. The RTL computes the same matrix with
the constant function ``ns_pkg::hsiao_columns``; no script generates it.

H for DATA_W = 32
-----------------

Data columns 0 to 31 as patterns (hex)::

   07 38 49 16 61 0e 70 13 2c 62 0d 51 1a 64 23 1c
   45 2a 52 15 68 31 46 0b 34 4a 25 58 19 26 43 4c

The matrix, one line per row, data bit 31 on the left::

   row  data 31 .......................... 0   check 6..0  weight
    6   11001010 01010101 00101010 01010100   1000000      15
    5   00100101 00110010 01100011 01010010   0100000      14
    4   00011001 00101100 10011000 11001010   0010000      14
    3   10011010 10010010 10010101 00100110   0001000      15
    2   10100101 01001001 10100101 00101001   0000100      15
    1   01100010 11000110 01010010 10101001   0000010      15
    0   01010100 10101001 01001100 10010101   0000001      15

Every data column has weight 3 (35 weight-3 patterns exist for seven rows).
At ``DATA_W`` 64 the 56 weight-3 patterns are all used and the last eight
columns have weight 5.

Encode and decode
-----------------

Check bit k is the XOR of the data bits whose column has a 1 in row k. The
syndrome of a codeword is ``H * codeword`` over GF(2), which equals the
re-encoded check bits XOR the stored check bits.

========================================  =============  ==================================
syndrome                                  status         data out, codeword out
========================================  =============  ==================================
zero                                      clean          unchanged
equal to column c (exactly one exists)    corrected      bit c flipped: raw XOR one-hot
any other nonzero value                   uncorrectable  raw bits, unchanged
========================================  =============  ==================================

A single error in a check bit has a unit-vector syndrome and is corrected
like any other. Every double error has an even-weight nonzero syndrome and
so is uncorrectable. A write-back stores the corrected codeword itself; it
is not re-encoded.

Frame and slot schedule
=======================

The frame counter runs through phases 0 to ``FRAME_LEN-1`` and advances
every cycle. A slot is an **issue cycle**: the grant, or the scrub or
write-back decision, happens in the slot, and the memory access happens in
the next cycle, from the memory command register. Nothing but the phase
decides which kind of operation may issue.

=====  ============  =========================================  ==============================
phase  slot          issues                                     memory pins, next cycle
=====  ============  =========================================  ==============================
0      write         ``wr_gnt = wr_req``                        write of encode(wr_data) XOR
                                                                wr_inject
1      read          ``rd_gnt = rd_req``                        read
2      scrub read    read of the sweep pointer if ``scrub_en``  read
3      write-back    oldest live queue entry, if any            write of a corrected codeword
4..    idle          nothing                                    ``mem_en`` low
=====  ============  =========================================  ==============================

A slot with nothing to issue, and a request whose address is at or above
``DEPTH``, leaves ``mem_en`` low in the next cycle. Throughput is one write
and one read per frame. A request is granted in the first slot of its kind
at or after the cycle in which it is raised.

The frame counter is a one-hot ring. It is self-correcting: phase 0
follows only when no phase below ``FRAME_LEN-1`` is hot, every other bit
takes its lower neighbour. A legal state is unchanged by this; an all-zero
or multi-hot state, which takes two upsets in one cycle, is one-hot again
within ``FRAME_LEN-1`` cycles. A sweep pointer at or above ``DEPTH-1`` wraps
to 0 at its next step.

Reset and cycle numbering
-------------------------

During reset the frame counter holds phase ``FRAME_LEN-1``, so no grant can
be given. At ``FRAME_LEN`` 4 the write-back strobe is high during reset;
nothing issues from it, since the queue is held empty.

**Cycle 0** begins at the first rising edge of ``clk`` at which ``rst_n`` is
sampled high; it is phase 0 (a write slot), and cycle n is phase
``n mod FRAME_LEN``. Frame f is cycles ``f*FRAME_LEN`` to
``f*FRAME_LEN + FRAME_LEN - 1``. The sweep pointer is 0 in cycle 0.
That edge samples the inputs like any other: ``init_req`` high in the cycle
before cycle 0 starts an initialization with T = -1, and ``init_busy`` is
high from cycle 0.

Timing at the defaults
----------------------

Frame f starts at cycle 4f. Each row shows where one operation is, cycle by
cycle: ``gnt`` or ``iss`` is its slot; M its command on the memory pins; D
read data on ``mem_rdata``; C the captured codeword; S the syndrome
register, from which the result leaves; O the output and report registers.

::

   cycle            4f  +1  +2  +3  +4  +5  +6  +7  +8  +9
   phase             0   1   2   3   0   1   2   3   0   1
   slot              W   R   S   B   W   R   S   B   W   R
   client write    gnt   M                                      snoop in +1
   client read         gnt   M   D   C   S   O                  rd_valid +6
   scrub read              iss   M   D   C   S                  enqueue end +6
   its write-back                                iss   M        memory +8

Read pipeline, grant in cycle G:

=======  ==========================================  =======================
cycle    what happens                                register loaded at end
=======  ==========================================  =======================
G        ``rd_gnt``; command and token formed        M: command and token
G+1      ``mem_en``, ``mem_addr`` on the pins        D: token
G+2      ``mem_rdata`` valid                         C: codeword, token
G+3      syndrome computed from C                    S: codeword, syndrome,
                                                     token
G+4      correction combinational from S             O: ``rd_*``, reports,
                                                     write-back queue
G+5      ``rd_valid`` and ``rd_data`` on the pins
=======  ==========================================  =======================

**READ_LAT = 5**: ``rd_valid`` is high in cycle G+5 for a read granted in
cycle G, for a clean, corrected, uncorrectable or out-of-range word alike.
Every read takes exactly this path; nothing stalls, bypasses or reorders.

Write timing, grant in cycle W: ``mem_en``, ``mem_we``, ``mem_addr`` and
``mem_wdata`` in cycle W+1; the write snoop is valid in cycle W+1;
``wr_addr_err`` is high in cycle W+1 for an out-of-range address.

Tokens and the correction pipeline
==================================

Every issued read, including an out-of-range client read, carries a token:

============  ===============================================================
field         meaning
============  ===============================================================
valid         a read occupies this stage
src_scrub     0: client read, 1: scrub read
addr_err      address at or above ``DEPTH``: no memory access was made
wb_ok         a correction of this word may still be written back; low in a
              client read token issued while ``init_busy`` is high, cleared
              by the hazard rule
addr          the word's address
============  ===============================================================

The token is registered with the command in the memory port (stage M) and
moves through stages D, C and S of ``ns_ecc_pipe`` one stage per cycle.
The captured codeword (C) loads only when the D token is valid and has no
address error; S loads the raw codeword and its syndrome only when the C
token is. The result leaves combinationally from S: token, status, the S
syndrome, the index of the flipped bit (``corr_bit``; 0 unless the status is
corrected), corrected data and corrected codeword. For an address-error
token the status, syndrome, index, data and codeword are all zero. While
the S token is not valid the other result fields are don't-care; every
consumer gates on the token's valid bit.

Scrubbing, write-back and the hazard rule
=========================================

Scrub reads
-----------

In each scrub slot with ``scrub_en`` high and ``init_busy`` low a read of
the sweep pointer issues with a scrub token, and the pointer advances,
wrapping from ``DEPTH-1`` to 0. With ``scrub_en`` low the slot is idle and
the pointer holds; queued write-backs still drain. While ``init_busy`` is
high every scrub slot is idle and the pointer serves as the initialization's
address counter (see `Memory initialization`_). A full sweep takes
``DEPTH * FRAME_LEN`` cycles: 16,384 cycles, 327.68 us at 50 MHz.
``sweep_done`` pulses in the cycle after the scrub result for address
``DEPTH-1`` leaves stage S, which is the same cycle as that word's report,
if it has one; no report of that sweep comes later.

Write-back queue
----------------

``WB_QUEUE_DEPTH`` entries, kept in age order with the live entries at the
front. Each holds a valid bit, an address and a corrected codeword. Each
cycle, in this order:

1. **Kill.** A valid write snoop kills every entry of its address.
2. **Issue.** In a write-back slot, the oldest remaining entry issues as a
   write of its codeword and leaves the queue. In any other cycle nothing
   issues.
3. **Enqueue.** A result whose token is valid, has no address error and
   still has ``wb_ok``, and whose status is corrected, is appended behind
   the remaining entries. If none is free it is dropped and ``wb_drop``
   pulses in the next cycle; the next sweep finds the word again.

Uncorrectable, clean and out-of-range results never enter the queue. A
client read and a scrub read of the same word may both enqueue it; both
write-backs store the same codeword.

In a cycle with ``init_busy`` high the queue issues nothing and takes
nothing, and it is empty at the end of the cycle, whatever the kill would
have left: the first such cycle flushes it. A result leaving stage S in such
a cycle is never enqueued and never gives ``wb_drop``. That alone would not
cover a client read granted in the last read slot before B: its result
leaves stage S after ``init_busy`` has fallen, and its correction would be
written back over a word the initialization has just written. So a client
read granted while ``init_busy`` is high carries ``wb_ok`` low in its token,
and its result is never enqueued, whenever it leaves stage S (at
``FRAME_LEN`` 4 that read is granted in B-2 and its result leaves S in
B+2). The write-back slots
of those cycles carry the initialization writes.

The hazard rule
---------------

Memory order is issue order, so every read goes to memory after every older
write and no forwarding is needed. The only hazard is a write-back that
would overwrite data a client wrote after the read that found the error. In
the cycle of each in-range client write's memory access (W+1), its address,
the write snoop, is compared with:

* the tokens in stages C and S, whose ``wb_ok`` is cleared on a match
  (the S token's match also clears ``wb_ok`` in the result moving into the
  queue in that very cycle);
* every queue entry, which is killed on a match.

No read token is in stage M or D in cycle W+1, at any legal ``FRAME_LEN``:
the access in stage M is the write itself, and stage D holds the command of
the slot before the write slot, the write-back slot at ``FRAME_LEN`` 4 or an
idle slot above it, neither of which issues a read. So the snoop is not
compared with those stages. Which reads the compare must see follows from
the slot order alone; the top-level checker asserts that no write snoop
meets a valid read token in stage M or D, so a change of slot order that
puts a read there fails every test that writes, instead of letting a scrub
write-back overwrite newer client data.

In cycle W+1 each stage holds the command of the slot that many cycles
back:

=======  ====================  ==========================  ==========================
stage    issued in             ``FRAME_LEN`` 4             ``FRAME_LEN`` 5
=======  ====================  ==========================  ==========================
M        W                     the write itself            the write itself
D        W-1, the last phase   write-back: no read token   idle: no read token
C        W-2                   scrub read                  write-back: no read token
S        W-3                   client read                 scrub read
=======  ====================  ==========================  ==========================

Exact write-back slot
---------------------

A correction found by a client read granted in frame f (stage S in cycle
G+4) or by a scrub read issued in frame f is enqueued at the end of its S
cycle. It becomes eligible in the next cycle, which is always before the
write-back slot of frame f+1 and after that of frame f. With k older live
entries ahead of it, it issues in the write-back slot of frame f+1+k (slots
with nothing left to issue do not count, entries killed before issuing do
not count), and memory is written in the following cycle. At the defaults a
scrub read at cycle 4f+2 finding a single-bit error is written back by the
command on the pins in cycle 4f+8, if the queue was empty. A correction
whose write-back slot would come after an initialization has started is
never written back (see `Memory initialization`_).

Memory initialization
=====================

After power-up the SRAM holds random bits, and every read of a word never
written reports an uncorrectable error. An initialization writes
``INIT_CODEWORD`` to every address from 0 to ``DEPTH-1``, one address in
each write-back slot, with the sweep pointer as its address counter. Reset
itself never writes the memory.

Start and timing
----------------

An initialization starts in any cycle T in which ``init_req`` is high and
``init_busy`` is low. ``init_req`` in a cycle with ``init_busy`` high is
ignored, so a strobe, or a level held high, starts exactly one
initialization until ``init_busy`` falls. Cycle T itself runs exactly as it
would without ``init_req``: a scrub read, a write-back, an enqueue and a
``wb_drop`` in T happen as usual. At the end of T the initialization flag
is set and the sweep pointer is set to 0; this wins over a scrub step in T.

Let W be the first write-back slot after T (the first cycle after T whose
phase is 3: one of T+1 to T+``FRAME_LEN``) and
B = W + (``DEPTH``-1) * ``FRAME_LEN`` the last one of the initialization.

=====================  ==============================================================
cycle                  what happens
=====================  ==============================================================
T                      ``init_req`` high, ``init_busy`` low: a normal cycle; at its
                       end the flag is set and the pointer set to 0
T+1                    ``init_busy`` high; the write-back queue is flushed at the end
                       of this cycle, and nothing issues from it
T+1 to B               ``init_busy`` high: scrub slots idle whatever ``scrub_en``
                       says; the queue stays empty; results leaving stage S are
                       reported and counted but never enqueued; client reads
                       granted here carry ``wb_ok`` low
W + n * FRAME_LEN      write-back slot n, for n = 0 to ``DEPTH-1``: the
                       initialization write of address n (the pointer) issues and
                       the pointer steps to n+1; from ``DEPTH-1`` it wraps to 0
W + n * FRAME_LEN + 1  ``mem_en``, ``mem_we``, ``mem_addr`` = n,
                       ``mem_wdata`` = ``INIT_CODEWORD``
B                      the write of ``DEPTH-1`` issues; at the end of B the flag
                       clears, with the pointer at 0
B+1                    ``init_busy`` low; the last write is on the memory pins and
                       the SRAM stores it at the end of this cycle
B+2                    ``init_done`` high, for this cycle only
first scrub slot       the background sweep resumes: the first scrub read with
after B                ``scrub_en`` high reads address 0
=====================  ==============================================================

``init_busy`` is high for B-T cycles: (``DEPTH``-1) * ``FRAME_LEN`` plus 1
to ``FRAME_LEN``, by the phase of T. At the defaults, with T in phase 1::

   cycle      T  +1  +2  +3  +4  +5  +6  +7  +8  ..  +16382 +16383 +16384 +16385
   phase      1   2   3   0   1   2   3   0   1  ..     3      0      1      2
   slot       R   S   B   W   R   S   B   W   R  ..     B      W      R      S
   init_req   1
   init_busy  0   1   1   1   1   1   1   1   1  ..     1      0      0      0
   issues         -  i0           -  i1          ..  i4095                   s0
   mem pins              w0              w1      ..          w4095
   init_done                                                        1

``-`` is an idle scrub slot, ``iN`` the initialization write of address N
and ``wN`` the same write on the memory pins, ``s0`` the first scrub read
after the initialization (address 0, if ``scrub_en`` is high). Client write
and read slots (W, R) run as always and are not shown.

Work in flight at the start
---------------------------

* Reads issued up to cycle T finish as usual: ``rd_*`` responses, reports,
  counters and ``sweep_done``. None of their corrections is written back: a
  result leaving stage S in T is enqueued and then flushed at the end of
  T+1; a later one is not enqueued.
* A write-back issued in T (when T is a write-back slot) reaches memory in
  T+1 as usual. Queue entries that have not issued by T are discarded.
* Scrub reads issued before T may still report ``sweep_done`` during the
  initialization.

Clients during an initialization
--------------------------------

Client slots do not change: a request is granted in the first slot of its
kind, a read takes ``READ_LAT`` cycles, and each access reaches memory in
the cycle after its grant. A client read returns what memory holds at its
access: a word the initialization has not reached may hold random bits and
is then reported as uncorrectable, or as corrected, like any other read; a
correction is not written back, also when the result leaves stage S after
``init_busy`` has fallen: the read's token carries ``wb_ok`` low from its
grant (see `Write-back queue`_). A client write granted in cycle G to
address a is stored, but if G comes before a's write-back slot
W + a * ``FRAME_LEN``, the initialization overwrites it.

**Usage rule:** clients start after ``init_busy`` falls. An access granted
in B+1 or later reaches memory after the last initialization write, and
every word then holds ``INIT_CODEWORD`` or what a client wrote since.

A cycle B+1 with ``init_req`` high starts the next initialization at once
(T = B+1); the ``init_done`` of the one that ended still pulses in B+2.

Reset during an initialization
------------------------------

Reset aborts an initialization: the flag clears, the pointer returns to 0,
and ``init_done`` does not pulse. The words already written keep
``INIT_CODEWORD`` and the rest keep what they held; a new ``init_req``
starts again from address 0. A reset in cycle B+1, after ``init_busy`` has
fallen, still drops the last write, which is then on the memory pins
(``mem_en`` falls at once): address ``DEPTH-1`` keeps what it held, and
``init_done`` does not pulse.

Flag and pointer
----------------

Both are triplicated, and each replica computes its own next state from its
own voted flag, pointer and frame counter, so one upset in a replica is
outvoted and healed in the next cycle. The first row that matches applies:

========================================  ==================  ====================
condition, in the replica's own view      flag next           pointer next
========================================  ==================  ====================
flag low, ``init_req`` high               high                0
flag high, write-back slot, pointer       low                 0
at or above ``DEPTH-1``
flag high, write-back slot, other         high                pointer + 1
pointer
flag low, scrub slot, ``scrub_en`` high   low                 pointer + 1, or 0
                                                              at or above
                                                              ``DEPTH-1``
any other cycle                           holds               holds
========================================  ==================  ====================

Errors and responses
====================

=================================  ======================  ==========================  ====================================
case                               client sees             reports                     memory
=================================  ======================  ==========================  ====================================
clean word                         data, flags 0           none                        none
one bit wrong in data              corrected data,         ``corr_pulse``,             corrected codeword written back in
                                   ``rd_corrected``        ``corr_addr``,              a write-back slot
                                                           ``corr_bit``, source
one bit wrong in check bits        data,                   as above                    as above
                                   ``rd_corrected``
two bits wrong                     raw data bits,          ``uncorr_pulse``,           never written back
                                   ``rd_uncorrectable``    ``uncorr_addr``,
                                                           ``uncorr_syndrome``,
                                                           source
nonzero syndrome matching no       as two bits wrong       as two bits wrong           never written back
column
read address >= ``DEPTH``          ``rd_valid`` at         none                        no access
                                   READ_LAT with
                                   ``rd_addr_err``,
                                   data 0
write address >= ``DEPTH``         ``wr_gnt`` on           none                        no access
                                   schedule,
                                   ``wr_addr_err`` one
                                   cycle later
request dropped before its grant   ignored                 a bound checker assertion   none
                                                           fires
client write after the read that                                                       that write-back cancelled
found an error
write-back queue full                                      ``wb_drop``                 correction waits for the next sweep
replicas disagree                                          ``tmr_err`` next cycle,     none; voters heal it in one cycle
                                                           counted in ``upset_count``
``init_req`` while ``init_busy``   nothing changes         none                        none
is high
client write during an             ``wr_gnt`` on schedule  none                        overwritten with ``INIT_CODEWORD``
initialization to an address not
yet reached
client read during an              ``rd_valid`` on         as for any read             a correction is not written back
initialization                     schedule, data as
                                   stored
reset asserted                     grants low, outputs                                 ``mem_en``, ``mem_we`` low at once,
                                   at reset values                                     address and data held to the next
                                                                                       edge; in-flight and queued work
                                                                                       discarded; an initialization aborted;
                                                                                       contents never touched but a write
                                                                                       cut short at its own address
=================================  ======================  ==========================  ====================================

Report pulses last one cycle, in the cycle after the result left stage S
(the same cycle as ``rd_valid`` for a client read). Scrub results are
reported like client results with ``err_from_scrub`` high; only one result
leaves the pipeline per cycle, so pulses never collide. ``rd_corrected``,
``rd_uncorrectable`` and ``rd_addr_err`` are mutually exclusive and high only
with ``rd_valid``; ``rd_data`` holds its last value between responses.
``corr_addr``, ``uncorr_addr`` and ``err_from_scrub`` reset to zero.

Corrected bit and syndrome
--------------------------

Flight software uses them to find stuck bits and multi-bit upset patterns.

===================  ===============  ============================================
register             loaded with      value
===================  ===============  ============================================
``corr_bit``         ``corr_addr``    index c of the codeword bit the decoder
                                      flipped, in the numbering of `Code`_: data
                                      bit i is i, check bit k is ``DATA_W + k``;
                                      0 to ``CODE_W-1``
``uncorr_syndrome``  ``uncorr_addr``  the syndrome of the raw stored codeword, bit
                                      k for row k of H; for an error in bits a
                                      and b, column a XOR column b
===================  ===============  ============================================

Each loads at the same clock edge as its address, so it is valid in the
cycle of the pulse, and holds until the next pulse of its kind. Both reset
to 0.

Error counters
--------------

Three ``COUNT_W``-bit counters, status rather than control:

=================  =========================================================
counter            counts one for every cycle in which
=================  =========================================================
``corr_count``     ``corr_pulse`` is high: a corrected client or scrub result
``uncorr_count``   ``uncorr_pulse`` is high: an uncorrectable client or scrub
                   result
``upset_count``    ``tmr_err`` is high
=================  =========================================================

Each counter loads at the same clock edge as its pulse, so in a cycle where
the pulse is high the count already includes it. With ``pulse(n)`` and
``count(n)`` the values in cycle n:

* ``count_clr`` high in cycle n: ``count(n+1) = pulse(n+1)``, so an event in
  the clearing cycle counts 1 after it.
* otherwise ``count(n+1) = count(n) + pulse(n+1)``, except that a count at
  all ones (``2**COUNT_W - 1``) holds: the counters saturate.
* reset clears all three; ``count_clr`` clears all three together.

``tmr_err`` is high in the cycle after a cycle in which any pair of replicas
of any protected register disagreed. A single upset in one replica is
healed by voter refresh or by the next load within one cycle, so it counts
exactly one. Upsets in several registers that disagree in the same cycle
count one together; a replica that stays wrong (a permanent fault) counts
one every cycle until it saturates. With ``TMR_CTRL`` = 0 ``upset_count``
stays 0.

A client must hold a raised request, its address and its write data until
the grant. A request dropped earlier is simply not granted; the bound
checker flags the protocol violation.

Triple modular redundancy
=========================

With ``TMR_CTRL`` = 1 every register whose single upset could shift the
schedule, send a memory write to an unintended address, or lose track of a
pending write-back is held in three replicas. One primitive, ``ns_tmr_reg``
(with ``ns_majority``), holds the replicas, one voter per replica, and a
disagreement output. When its enable is low each replica reloads from its
own voter (voter refresh), so an upset lives for one cycle and two upsets in
different cycles never add up. The frame counter, the sweep pointer and the
initialization flag give each replica its own next-state logic fed by its
own voters, so one upset or transient anywhere in them or their next-state
logic is outvoted. The disagreement outputs are
ORed and registered into ``tmr_err``. Replicas and voters carry ``keep``
attributes so that synthesis cannot merge them; ``make elab`` counts them
after a flattened synthesis: every bit must keep all its replicas, except a
bit that synthesis finds constant (such as the stage-M token's address-error
bit when ``DEPTH`` = ``2**ADDR_W``), which goes from every replica at once.

Protected registers:

========================  ===============  ======================================
register                  unit             bits per replica
========================  ===============  ======================================
frame counter (one-hot)   ns_slot_sched    ``FRAME_LEN``
sweep pointer             ns_slot_sched    ``ADDR_W``
initialization flag       ns_slot_sched    1
memory command            ns_mem_port      en, we
memory address            ns_mem_port      ``ADDR_W`` address, without reset
stage-M token             ns_mem_port      token
stage D, C, S tokens      ns_ecc_pipe      token each
write snoop               ns_wr_port       valid, ``ADDR_W`` address
queue entries             ns_scrub_ctrl    valid, ``ADDR_W`` address per entry
========================  ===============  ======================================

A single upset in any replica, at any cycle, leaves every port cycle for
cycle unchanged except ``tmr_err``.

Unprotected registers, and what one upset in one of them can do:

==================================  ==============================================
register                            effect of one upset
==================================  ==============================================
``mem_wdata`` register              one write stores a codeword with one wrong
                                    bit; the next read or sweep corrects it
C codeword                          the word reads as corrected (a needless but
                                    harmless write-back of the right codeword)
S codeword or syndrome              one wrong datum, flag, ``corr_bit`` or
                                    ``uncorr_syndrome``; at worst a write-back of
                                    a codeword with one wrong bit, which the next
                                    sweep corrects
queue codeword                      a write-back of a codeword with one wrong
                                    bit, which the next sweep corrects
``rd_*`` output registers,          one wrong output for one cycle
``wr_addr_err``
report registers: pulses,           one wrong, missed or spurious report; a wrong
addresses, source, ``corr_bit``,    ``corr_bit`` or ``uncorr_syndrome`` until the
``uncorr_syndrome``                 next report of its kind
``tmr_err`` register                one spurious or missed ``tmr_err`` pulse
``init_done`` and its one-cycle     one missed or spurious ``init_done`` pulse;
delay register                      ``init_busy`` is unaffected
``corr_count``, ``uncorr_count``,   the count is off by that bit's weight from
``upset_count``                     the next cycle on and keeps counting from
                                    there (an upset to all ones saturates it)
                                    until ``count_clr`` or reset; nothing else
                                    changes
==================================  ==============================================

The counters count the events that set the pulse registers, so an upset in
a pulse register or in ``tmr_err`` itself is not counted.

With ``TMR_CTRL`` = 0 each protected register is one flop and no voter;
``tmr_err`` stays low.

Reset
=====

``rst_n`` low clears at once: the frame counter (to phase
``FRAME_LEN-1``), the sweep pointer (to 0), the initialization flag, the
memory command enables, every token's valid bit, the queue's valid bits, the
write snoop, every output register and every report register, including
``init_done``, its delay register, ``corr_bit``, ``uncorr_syndrome`` and the
three counters. ``mem_en`` and ``mem_we`` go low asynchronously; in-flight
reads and queued write-backs are discarded, and a running initialization is
aborted without ``init_done``. Reset never writes the memory: its contents
survive reset unchanged. A word
whose write-back was pending keeps its single-bit error until a later read
or sweep corrects it. Data registers (captured codewords, syndrome, queue
codewords, ``mem_wdata``) are not reset; nothing reads them before they are
loaded.

**The address and data pins hold at the assertion.** ``mem_addr`` and
``mem_wdata`` come from registers without reset: when ``rst_n`` falls they
keep their value until the next rising edge of ``clk``, and only ``mem_en``
and ``mem_we`` change at once. From that edge on ``mem_addr`` is 0, since
nothing issues during reset, and ``mem_wdata`` holds. So the SRAM, which
samples its pins at the rising edge, sees the address and codeword of an
access in progress unchanged however close to that edge ``rst_n`` falls;
no write can go to an address nobody asked for. A write to address A that
is on the pins when ``rst_n`` falls may be cut short: it is written in full
if ``mem_we`` fell after the macro's hold time, not at all if it fell before
its setup time, and inside that window the macro may leave A with its old
codeword, its new one, or a mix of their bits. A mix that is not a codeword
is reported by the next read or sweep of A like any other upset; every other
word is untouched. ``mem_addr`` is unknown from power-up until the first
edge of ``clk``, so a reset at power-up must span at least one rising edge;
otherwise the address replicas may still disagree in cycle 0, which
``tmr_err`` and ``upset_count`` would report.

Units and interfaces
====================

Each unit is one module in ``rtl/``. Between units, signals are named
``source_destination_meaning_stage``: units ``sched``, ``wrp``, ``rdp``,
``scrub``, ``memp``, ``pipe``, ``rep``, or ``all`` for several destinations;
stages ``g`` (issue cycle), ``m`` (memory command on the pins), ``s``
(result from stage S), ``q`` (state with no pipeline stage). Width-dependent
struct types come from ``ns_pkg::ns_types #(DATA_W, ADDR_W)``, a
parameterized class used only as a namespace for typedefs.

==============  ================================================================
unit            function
==============  ================================================================
ns_pkg          constants, slot phases, READ_LAT, queue depth, H matrix
                and encode functions, ``ecc_status_t``, ``slot_t``,
                width-dependent structs
ns_majority     bitwise two-of-three voter
ns_tmr_reg      replicated register with per-replica voter, refresh, mismatch
ns_slot_sched   frame counter, slot strobes, sweep pointer, initialization
                flag
ns_hsiao_enc    check bits from data
ns_hsiao_dec    correction and classification from codeword and syndrome
ns_ecc_pipe     stages D, C, S with tokens and the snoop clear; flipped-bit
                index
ns_wr_port      write handshake, range check, encode, inject, snoop
ns_rd_port      read handshake, range check, token, ``rd_*`` registers
ns_scrub_ctrl   scrub read, write-back queue, hazard kill, ``sweep_done``,
                initialization write command
ns_mem_port     memory command register M and stage-M token
ns_err_report   report registers, ``tmr_err``, ``init_done``, counters
nibble_scrub    top, wiring only
==============  ================================================================

Inter-unit signals at the top:

==========================  ===============  ====================================
signal                      type             meaning
==========================  ===============  ====================================
``sched_all_slot_g``        ``slot_t``       one-hot slot strobe of this cycle
``sched_scrub_ptr_g``       ADDR_W           sweep pointer, also the
                                             initialization address
``sched_all_init_busy_q``   1                initialization flag (voted); the
                                             ``init_busy`` port
``sched_rep_init_last_g``   1                the write of ``DEPTH-1`` issues
                                             in this write-back slot (cycle B)
``wrp_memp_cmd_g``          ``mem_cmd_t``    write command (en = in-range grant)
``rdp_memp_cmd_g``          ``mem_cmd_t``    read command (en = in-range grant)
``rdp_memp_token_g``        ``token_t``      client token (valid = grant)
``scrub_memp_rdcmd_g``      ``mem_cmd_t``    scrub read command
``scrub_memp_token_g``      ``token_t``      scrub token
``scrub_memp_wbcmd_g``      ``mem_cmd_t``    write-back command
``scrub_memp_initcmd_g``    ``mem_cmd_t``    initialization write command
                                             (en = busy write-back slot)
``memp_pipe_token_m``       ``token_t``      stage-M token
``wrp_all_snoop_m``         ``snoop_t``      write snoop, cycle W+1
``pipe_all_result_s``       result           combinational from stage S:
                                             token, status, syndrome,
                                             ``corr_bit``, data, codeword,
                                             packed in that order from the
                                             most significant field
``scrub_rep_sweep_done_s``  1                to be registered as ``sweep_done``
``scrub_rep_wb_drop_s``     1                to be registered as ``wb_drop``
``*_rep_tmr_err_*``         1 each           replica disagreement, per unit
==========================  ===============  ====================================

Unit port lists
---------------

Parameters are passed by name; every unit checks the ones it uses.

::

   ns_majority #(WIDTH)
     in  [WIDTH-1:0] replica_a, replica_b, replica_c
     out [WIDTH-1:0] voted

   ns_tmr_reg #(WIDTH, TMR_CTRL, logic [WIDTH-1:0] RESET_VALUE)
     in  clk, rst_n
     in  [NUM_REP-1:0] en_rep                 per-replica enable
     in  [NUM_REP-1:0][WIDTH-1:0] d_rep       per-replica next value
     out [NUM_REP-1:0][WIDTH-1:0] q_rep       per-replica voted value
     out mismatch                             replicas differ (combinational)
     (NUM_REP = ns_pkg::num_replicas(TMR_CTRL); replica i loads d_rep[i] when
      en_rep[i], else its own voted value q_rep[i]; with TMR_CTRL = 0,
      q_rep[0] is the flop and mismatch is 0)

   ns_slot_sched #(FRAME_LEN, DEPTH, ADDR_W, TMR_CTRL)
     in  clk, rst_n, scrub_en, init_req
     out slot_t sched_all_slot_g
     out [ADDR_W-1:0] sched_scrub_ptr_g
     out sched_all_init_busy_q, sched_rep_init_last_g
     out sched_rep_tmr_err_g

   ns_hsiao_enc #(DATA_W)
     in  [DATA_W-1:0] data_in
     out [CHECK_W-1:0] check_out

   ns_hsiao_dec #(DATA_W)
     in  [CODE_W-1:0] codeword_in
     in  [CHECK_W-1:0] syndrome_in
     out [CODE_W-1:0] flip_out                one-hot or zero
     out [CODE_W-1:0] codeword_out            codeword_in XOR flip_out
     out ecc_status_t status_out

   ns_ecc_pipe #(DATA_W, ADDR_W, TMR_CTRL)
     in  clk, rst_n
     in  token_t memp_pipe_token_m
     in  [CODE_W-1:0] mem_rdata
     in  snoop_t wrp_all_snoop_m
     out ecc_result_t pipe_all_result_s
     out pipe_rep_tmr_err_s

   ns_wr_port #(DATA_W, DEPTH, ADDR_W, TMR_CTRL)
     in  clk, rst_n, slot_t sched_all_slot_g
     in  wr_req, wr_addr, wr_data, wr_inject
     out wr_gnt, wr_addr_err
     out mem_cmd_t wrp_memp_cmd_g
     out snoop_t wrp_all_snoop_m
     out wrp_rep_tmr_err_m

   ns_rd_port #(DATA_W, DEPTH, ADDR_W)
     in  clk, rst_n, slot_t sched_all_slot_g
     in  rd_req, rd_addr
     out rd_gnt
     out mem_cmd_t rdp_memp_cmd_g, token_t rdp_memp_token_g
     in  ecc_result_t pipe_all_result_s
     out rd_data, rd_valid, rd_corrected, rd_uncorrectable, rd_addr_err

   ns_scrub_ctrl #(DATA_W, DEPTH, ADDR_W, TMR_CTRL, INIT_DATA)
     in  clk, rst_n, slot_t sched_all_slot_g
     in  [ADDR_W-1:0] sched_scrub_ptr_g, scrub_en, sched_all_init_busy_q
     in  ecc_result_t pipe_all_result_s
     in  snoop_t wrp_all_snoop_m
     out mem_cmd_t scrub_memp_rdcmd_g, token_t scrub_memp_token_g
     out mem_cmd_t scrub_memp_wbcmd_g, scrub_memp_initcmd_g
     out scrub_rep_sweep_done_s, scrub_rep_wb_drop_s
     out scrub_rep_tmr_err_q

   ns_mem_port #(DATA_W, ADDR_W, TMR_CTRL)
     in  clk, rst_n, slot_t sched_all_slot_g
     in  mem_cmd_t wrp_memp_cmd_g, rdp_memp_cmd_g, scrub_memp_rdcmd_g,
         scrub_memp_wbcmd_g, scrub_memp_initcmd_g
     in  token_t rdp_memp_token_g, scrub_memp_token_g
     out mem_en, mem_we, mem_addr, mem_wdata
     out token_t memp_pipe_token_m
     out memp_rep_tmr_err_m

   ns_err_report #(DATA_W, ADDR_W, TMR_SOURCES, COUNT_W)
     in  clk, rst_n
     in  ecc_result_t pipe_all_result_s
     in  scrub_rep_sweep_done_s, scrub_rep_wb_drop_s, sched_rep_init_last_g
     in  [TMR_SOURCES-1:0] all_rep_tmr_err
     in  count_clr
     out corr_pulse, corr_addr, corr_bit, uncorr_pulse, uncorr_addr,
         uncorr_syndrome, err_from_scrub, sweep_done, tmr_err, wb_drop,
         init_done, corr_count, uncorr_count, upset_count

Instance names
--------------

Tests force upsets into single replicas by hierarchical name, so these names
are part of the interface. In ``ns_tmr_reg`` the replicas are one packed
register ``replica_q[NUM_REP-1:0][WIDTH-1:0]``; replica i is bits
``i*WIDTH +: WIDTH``.

====================  ======================================================
unit                  instances
====================  ======================================================
``nibble_scrub``      ``u_sched``, ``u_wr_port``, ``u_rd_port``,
                      ``u_mem_port``, ``u_ecc_pipe``, ``u_scrub_ctrl``,
                      ``u_err_report``
``ns_slot_sched``     ``u_frame_tmr`` (one-hot frame counter),
                      ``u_sweep_tmr`` (sweep pointer), ``u_init_tmr``
                      (initialization flag)
``ns_mem_port``       ``u_cmd_tmr`` (en, we), ``u_addr_tmr`` (address, no
                      reset: ``ns_tmr_reg`` with ``ASYNC_RESET`` 0),
                      ``u_token_tmr``
``ns_ecc_pipe``       ``u_token_d_tmr``, ``u_token_c_tmr``, ``u_token_s_tmr``
``ns_wr_port``        ``u_snoop_tmr``
``ns_scrub_ctrl``     ``u_queue_tmr`` (valid and address of every entry)
====================  ======================================================

The memory port selects exactly one source per slot by the strobe: the
write command in the write slot, the client read command and token in the
read slot, the scrub read command and token in the scrub slot, in the
write-back slot the initialization command when it is enabled and the
write-back command otherwise, nothing in other slots. The two write-back
slot sources are never enabled together: while ``init_busy`` is high the
queue issues nothing. Its ``mem_en``,
``mem_we``, address and stage-M token flops load every cycle. The address
loads the selected command's address only when that command is enabled, and
the token the selected token only when it is valid, so both are all zero in
a cycle with nothing to issue, whatever a source with no request carries (a
client's address lines, the sweep pointer with ``scrub_en`` low, an
address at or above ``DEPTH``). The write data loads only with an enabled
write. The address register has no reset (its replicas hold at the
assertion of ``rst_n``); the enables and the token reset to zero.

Assertions
==========

Bound checker modules (``rtl/chk/``) hold the concurrent assertions; every
simulation binds them with assertions on.

===============  ==============================================================
checker          properties
===============  ==============================================================
ns_sched_chk     the frame ring one-hot ``FRAME_LEN-1`` cycles after any
                 state, and staying so; exactly one strobe of each kind per
                 frame, in its phase and in frame order; no strobe in idle
                 phases; the pointer goes to 0 at an initialization start, and
                 otherwise changes only at a scrub slot with ``scrub_en``
                 (initialization flag low) or a write-back slot (flag high),
                 by one step or a wrap to 0; the flag rises only after
                 ``init_req`` with the flag low, falls only at a write-back
                 slot with the pointer at ``DEPTH-1``, and
                 ``sched_rep_init_last_g`` marks exactly that slot
ns_pipe_chk      a token leaves S exactly three cycles after it was in M;
                 order kept; status one-hot for a valid in-range token; a
                 corrected result's ``corr_bit`` names the column of H equal
                 to its syndrome
ns_memp_chk      at most one source asks per cycle, and only in its slot (the
                 initialization command only in the write-back slot, as a
                 write); the pins and the stage-M token carry what was asked
                 one cycle before; ``mem_addr`` zero and the stage-M token
                 all zero in a cycle after nothing was asked; ``mem_addr``
                 unchanged from the assertion of ``rst_n`` to the next edge,
                 and zero in the cycle after every edge in reset
ns_scrub_chk     a write-back issues only in a write-back slot, from a live
                 entry, with a zero-syndrome codeword, never after a client
                 write to its address since its read; no silent overflow; one
                 scrub read per frame while ``scrub_en`` is high; no
                 uncorrectable result enters the queue, and every queued
                 codeword has a zero syndrome; no scrub read, no write-back
                 and no enqueue while the initialization flag is high, and an
                 empty queue after its first cycle; the initialization
                 command exactly in every write-back slot while the flag is
                 high, to the pointer, with ``INIT_CODEWORD``
ns_rep_chk       counters never decrease except on ``count_clr``, and each
                 changes exactly as its pulse, ``count_clr`` and saturation
                 say; ``corr_bit`` and ``uncorr_syndrome`` change only with
                 their pulse; ``init_done`` exactly two cycles after
                 ``sched_rep_init_last_g``
ns_top_chk       request held with stable address and data until its grant
                 (a drop fires); grants only in their slot and only with a
                 request; ``rd_valid`` exactly READ_LAT after each ``rd_gnt``;
                 ``mem_we`` only in the cycle after a write or write-back
                 slot; no access for an out-of-range address; response flags
                 mutually exclusive; ``init_busy`` rises exactly in the cycle
                 after ``init_req`` with ``init_busy`` low and falls only after
                 the write of ``DEPTH-1``; while ``init_busy`` is high, no
                 access in the cycle after a scrub slot, and initialization
                 writes only in the cycle after a write-back slot, each of
                 ``INIT_DATA`` with a zero syndrome to the next address from
                 0; ``init_done`` exactly two cycles after ``init_busy``'s
                 last high cycle; a client read token issued while
                 ``init_busy`` is high has ``wb_ok`` low; a write-back on the
                 pins only of a word with a queued correction from a read
                 issued since ``init_busy`` was last high; no write snoop
                 meets a valid read token in stage M or D (the slot order the
                 snoop compare relies on)
===============  ==============================================================

Verification
============

The reference model in ``tests/model`` is written from this document, not
from the RTL. It builds H from the construction rule, confirms minimum
distance four over GF(2) with ``galois``, and predicts every grant, memory
command, read response, report pulse and register, counter and
initialization output cycle by cycle from the stimulus and the SRAM
contents; ``mem_addr`` is compared in every cycle, zero with ``mem_en``
low but where ``rst_n`` falls. Tests of a reset asserted between two edges
also probe the pins inside the cycle. A behavioural SRAM model with random initial contents
flips chosen stored bits on command. A scoreboard compares every cycle and
records the grant-to-data latency of every read; a test fails unless the
minimum and maximum both equal ``READ_LAT``. Tests start from random flop
values (Verilator ``--x-initial unique``) and random memory contents, on
fixed seeds.

Test plan and cover points
--------------------------

Every simulation build is instrumented (Verilator ``--coverage-line
--coverage-user``) and writes its coverage data; ``make coverage`` runs the
tests once, merges what that run wrote with ``verilator_coverage`` and fails
below 90 % of the design's line points or below 90 % of its branch points,
or if any cover point below was never hit. Verilator types every point:
``line`` points are statement blocks (each process body, ``if`` or ``else``
arm of a chain, ``case`` item), ``branch`` points the taken and not-taken
outcome of each decision (``if``, ``?:``); the two are counted apart, from
``verilator_coverage``'s own totals per type. The checkers carry no line or
branch points, only their cover properties. A point is counted once for
each top-level build it is elaborated under, so a unit's point hit only in
its unit bench still counts as missed in the top-level builds. Excluded
from line coverage, each region marked in the source with its reason: the
constant functions of ``ns_pkg`` and its type-namespace class, neither of
which runs in simulation.

Cover points are ``cover property`` statements in the bound checkers; one
that is bound in several builds counts as hit when any of them hits it.

One ``make coverage-nibble_scrub`` run merged 63 simulations: 95.8 % of
the line points (548 of 572), 98.1 % of the branch points (259 of 264) and
all 69 cover points below. The missed points, none of them excluded:

* ``ns_tmr_reg``'s voter-refresh arm in the instances whose enable is tied
  high: 17 line points in the frame ring, the memory command and token, the
  write snoop and the pipeline tokens, and the 3 not-taken branch points of
  the address register (``u_addr_tmr``, without reset), counted once per
  parameter set;
* ``ns_pkg``'s ``hsiao_encode`` (4 line and 2 branch points), a constant
  function that works out ``INIT_CODEWORD`` at elaboration;
* the saturation hold of ``ns_err_report`` at ``COUNT_W`` 16 (3 line
  points), which takes 65535 events; the short ``COUNT_W`` builds reach it.

=============================  ===============================  =================================================
feature or case                tests                            cover points (checker)
=============================  ===============================  =================================================
slot kinds                     slot scheduler, top-level        ``c_write_slot_used``, ``c_read_slot_used``,
                               random traffic and soak          ``c_scrub_slot_used``, ``c_writeback_slot_used``
                                                                (memp); ``c_wr_gnt``, ``c_rd_gnt`` (top)
clean word                     every read test                  ``c_result_clean`` (pipe), ``c_read_clean`` (top)
one bit wrong in data          single-bit upsets, pipeline      ``c_corrected_data_bit`` (pipe),
                                                                ``c_read_corrected`` (top)
one bit wrong in check bits    single-bit upsets, pipeline      ``c_corrected_check_bit`` (pipe)
two bits wrong                 double-bit upsets, pipeline      ``c_uncorrectable_double`` (pipe),
                                                                ``c_read_uncorrectable`` (top)
syndrome matching no column    pipeline random codewords        ``c_uncorrectable_no_column`` (pipe)
read address >= ``DEPTH``      out-of-range (second             ``c_result_addr_err`` (pipe),
                               configuration), pipeline         ``c_read_addr_err`` (top)
write address >= ``DEPTH``     out-of-range                     ``c_write_addr_err`` (top)
request dropped before grant   dropped-request runs             ``c_wr_req_dropped``, ``c_rd_req_dropped``,
                                                                ``c_rd_addr_changed`` (top)
write-back cancelled           hazard tests, snoop in stages    ``c_wb_cancelled_in_c``,
                               C and S, queue kills             ``c_wb_cancelled_in_s`` (pipe);
                                                                ``c_wb_cancelled_in_queue`` (scrub)
write-back queue full          queue overflow, fill and drain   ``c_queue_full``, ``c_wb_drop`` (scrub)
upset in a protected register  replica upsets in every unit,    ``c_upset_frame``, ``c_upset_sweep_ptr``,
                               TMR upsets under traffic,        ``c_upset_init_flag`` (sched);
                               upsets during an initialization  ``c_upset_mem_cmd``, ``c_upset_mem_addr``,
                                                                ``c_upset_token_m`` (memp);
                                                                ``c_upset_token_d``, ``c_upset_token_c``,
                                                                ``c_upset_token_s`` (pipe); ``c_upset_snoop``
                                                                (top); ``c_upset_queue`` (scrub)
reset in each phase            reset mid-frame and              ``c_reset_in_write_phase``,
                               mid-pipeline, reset with a       ``c_reset_in_read_phase``,
                               pending write-back               ``c_reset_in_scrub_phase``,
                                                                ``c_reset_in_writeback_phase``,
                                                                ``c_reset_in_idle_phase`` (sched);
                                                                ``c_reset_wb_pending`` (scrub)
reset cutting a write short    reset asserted in mid-cycle      ``c_reset_cuts_client_write``,
                               with a client write, a scrub     ``c_reset_cuts_writeback``,
                               write-back and an                ``c_reset_cuts_init_write`` (memp)
                               initialization write on the
                               pins
slot issuing nothing, its      idle slots with nonzero          ``c_idle_write_addr``, ``c_idle_read_addr``,
source's address nonzero       addresses, every top-level test  ``c_idle_scrub_addr``,
                               with random idle fields          ``c_read_token_no_access`` (memp)
background sweep               full sweep, scrub pause          ``c_sweep_wrap`` (sched); ``c_sweep_done``,
                                                                ``c_scrub_paused`` (scrub)
initialization started, done   power-up initialization, and     ``c_init_start``, ``c_init_done`` (top)
                               every initialization test
initialization aborted         reset in mid-initialization      ``c_init_abort`` (top)
``init_req`` while busy        requests while busy; a request   ``c_init_req_ignored``,
                               held through the cycle after     ``c_init_restart_at_end`` (top)
                               ``init_busy`` falls
clients while initializing     clients during an                ``c_init_client_write``, ``c_init_client_read``
                               initialization                   (top)
read granted in the last read  the last read of an              ``c_init_last_read_corrected`` (top)
slot before B, corrected       initialization (both
                               configurations)
counters saturate              counter saturation (short        ``c_corr_count_saturated``,
                               ``COUNT_W`` builds)              ``c_uncorr_count_saturated``,
                                                                ``c_upset_count_saturated`` (rep)
counters cleared               counter clear, counter           ``c_clear_with_corr``, ``c_clear_with_uncorr``,
                               saturation                       ``c_clear_with_upset``, ``c_clear_without_event``
                                                                (rep)
corrected bit index            ``corr_bit`` at every codeword   ``c_corr_bit_data``, ``c_corr_bit_check`` (rep)
                               position
=============================  ===============================  =================================================

A reset falls "in phase p" when ``rst_n`` is sampled high at the edge that
starts a cycle of phase p and low at the edge that ends it. The idle-phase
reset exists only at ``FRAME_LEN`` above 4.

A dropped request, or a read address changed before its grant, is covered
at the falling edge of the cycle in which it happens, against the request
as it stood at the last rising edge: the hold assertion fails at the next
rising edge and stops the simulation, and Verilator may run that
assertion's action before it counts a cover property of the same edge.
The initialization is aborted when ``rst_n`` is sampled low at the edge
after a cycle with ``init_busy`` high. A write is cut short by reset when
``rst_n`` is sampled high at the edge that loads it and low at the next,
which still samples its nonzero address on ``mem_addr``; clock-edge sampling
cannot tell a fall just after the first edge from one in mid-cycle, which
the test's own probes check between the edges. A counter saturates when its pulse
comes while it is at all ones; a clear comes with an event when the pulse
is high in the cycle after ``count_clr``, and without one when no pulse is
high then and some count was nonzero.

Formal proofs
-------------

``make formal`` proves eight control properties with SymbiYosys in prove mode
(unbounded), from three harnesses in ``tests/formal``. Each harness writes
its properties as clocked one-expression assertions over its own helper
state (reference phase, histories, counters) and reads internal state by
hierarchical name where a property is about it. The target fails unless
every task's status is PASS; a task stops at 120 seconds.

=====  ==========================  =================  ==============  ===========  ==========
no.    property                    harness            parameters      engine       result
=====  ==========================  =================  ==============  ===========  ==========
1      frame ring one-hot within   ns_formal_sched    full, four      k-induction  PASS, <1 s
       ``FRAME_LEN-1`` cycles of                      sets
       any state, then one strobe
       of each kind per frame
2      grant only with a request   ns_formal_top      reduced, four   k-induction  PASS, 10 s
       in its own slot, and                           sets
       always there
3      token leaves S exactly      ns_formal_pipe,    full, TMR_CTRL  k-induction  PASS, 23 s
       three cycles after M;       ns_formal_top      1 and 0;
       ``rd_valid`` exactly                           reduced, four
       READ_LAT after ``rd_gnt``                      sets
4      no write-back of an         ns_formal_top      reduced, four   k-induction  PASS, 10 s
       address a client wrote                         sets
       after the read that found
       the error
5      no access at or above       ns_formal_top      reduced, four   k-induction  PASS, 13 s
       ``DEPTH``; ``mem_we`` only                     sets
       after a write or
       write-back slot
6      an uncorrectable result     ns_formal_top      reduced, four   k-induction  PASS, 26 s
       never enters the queue                         sets
7      ``mem_addr`` zero in every  ns_formal_top      reduced, four   k-induction  PASS, 8 s
       cycle with ``mem_en`` low                      sets
       (but the cycle in which
       ``rst_n`` falls)
8      no write-back of a          ns_formal_top      reduced, four   k-induction  PASS, 11 s
       correction found by a                          sets
       client read granted while
       ``init_busy`` was high
=====  ==========================  =================  ==============  ===========  ==========

The four sets are ``FRAME_LEN`` 4 and 5, each with ``TMR_CTRL`` 1 and 0.
Full: ``DATA_W`` 32 and ``ADDR_W`` 12, with ``DEPTH`` 4096 at ``FRAME_LEN``
4 and 3000 at 5. Reduced: ``DATA_W`` 8, ``ADDR_W`` 3, ``DEPTH`` 5, which
leaves out-of-range addresses. The engine is ``smtbmc yices``, base case
and induction step to depth 24. Times are the sum of sby's clock times over
a property's tasks (the status file's seconds) in one ``make
formal-nibble_scrub`` run with ``JOBS`` 4 on a shared 8-core machine, on the
RTL whose memory address loads only with an enabled command.

The assertions of each property, in the harness and as concurrent SVA in
the bound checkers:

=====  ============================================  ==============================================
no.    harness assertions                            bound checker assertions
=====  ============================================  ==============================================
1      ``a_ring_settles``, ``a_ring_locks``,         ns_sched_chk: ``a_ring_settles``,
       ``a_strobes_in_phase``                        ``a_ring_stays_one_hot``, ``a_frame_order``,
                                                     ``a_write_period`` and the read, scrub and
                                                     write-back periods
2      ``a_grant_wr``, ``a_grant_rd``                ns_top_chk: ``a_wr_gnt_in_slot``,
                                                     ``a_rd_gnt_in_slot``, ``a_wr_gnt_given``,
                                                     ``a_rd_gnt_given``
3      ``a_token_transit``, ``a_latency_rd_valid``   ns_pipe_chk: ``token_delivered``,
                                                     ``token_in_order``, ``snoop_skips_d``,
                                                     ``snoop_clears_c``, ``snoop_clears_s``;
                                                     ns_top_chk: ``a_rd_valid_latency``,
                                                     ``a_snoop_no_read_in_m_or_d``
4      ``a_hazard_wb_not_overtaken``                 ns_scrub_chk: ``a_wb_not_overtaken``
5      ``a_mem_in_range``, ``a_mem_no_oor_access``,  ns_top_chk: ``a_mem_addr_in_range``,
       ``a_mem_we_slot``                             ``a_mem_no_oor_access``, ``a_mem_we_slot``
6      ``a_queue_uncorr_not_queued``,                ns_scrub_chk: ``a_uncorrectable_not_queued``,
       ``a_queue_syndrome_zero``                     ``a_queue_syndrome_zero``
7      ``a_addr_zero_when_idle``                     ns_memp_chk: ``a_addr_zero_idle``
8      ``a_init_no_writeback_of_init_read``          ns_top_chk: ``a_init_read_no_writeback``
=====  ============================================  ==============================================

In simulation the ring assertions of ns_sched_chk see legal ring states
only: the tests that deposit illegal frame states build without the
checkers, since the phase assertions would stop them.

Why reduced: the full sizes were tried on the top harness. The grant,
latency and memory proofs at the defaults finish within a minute each, but
the latency proof at the second configuration took about five minutes and
the queue proof did not finish in ten at either, since the codeword and
syndrome registers grow with ``DATA_W`` and every address compare with
``ADDR_W``. These properties depend on ``DATA_W`` only through the code,
built by the same rule at every width, and on ``ADDR_W`` only through
equality and range compares.

The top harness also proves three helper invariants in every task, which
make the properties inductive: the frame ring equals the reference phase
(``h_sched_aligned``), the sweep pointer is below ``DEPTH``
(``h_ptr_in_range``), and the hazard count equals the watched word's queue
entries once the cycle's report and write-back are counted
(``h_watch_count_exact``).

Assumptions. ``ns_formal_sched`` and ``ns_formal_pipe`` assume nothing: the
design's flops start in any state, replicas may disagree, and ``rst_n`` and
every input are free in every cycle. ``ns_formal_top`` assumes ``rst_n`` low
in the first cycle, since its reference schedule starts from reset, and a
watched address that is any value but the same in every cycle; every other
input, including ``rst_n`` after the first cycle, is free in every cycle.
No property assumes the request protocol: the grant rule holds for any
client, and a dropped request is simply never granted. The asynchronous
reset is modelled with Yosys ``async2sync``, so the proofs see reset change
at clock edges only. No upset is injected during a proof; that a single
upset is outvoted is shown by the tests.

Property 4 is stated from the pins and reports alone. In a read's report
cycle, ``corr_pulse`` for the watched address, without ``wb_drop`` and with
``init_busy`` low in the cycle before, from a read of that address at the
pins four cycles earlier whose command issued with ``init_busy`` low, with
no client write of the address at the pins in the three cycles between,
adds one to a count; a client write of the address clears it, and every
write-back of the address at the pins must find it above zero and takes
one. A client write is a write at the pins in the cycle after a write slot,
a write-back one in the cycle after a write-back slot with ``init_busy``
low, by the reference schedule.

Property 7 is the address at rest: whenever ``mem_en`` is low, ``mem_addr``
is zero, out of reset and from the first edge in reset on. The address
register has no reset, so two cycles are left out: the first cycle of the
trace (the assumed reset, in which the address replicas hold any values)
and any cycle in which ``rst_n`` has just fallen, where the address holds
until the next edge (see `Reset`_). No assumption is made about the address
replicas; from the first edge on they load the same value every cycle.

Property 8 is stated from the pins and reports too: a write-back of the
watched address at the pins needs a correction of it counted as in property
4, since the last cycle with ``init_busy`` high, so from a read whose command
issued with ``init_busy`` low. A client read granted in the last read slot
before B, whose result leaves stage S after ``init_busy`` has fallen, gives
no such correction, and its word was just rewritten by the initialization.

Every property was shown to fail on a faulty copy of the RTL (the product
is unchanged): a plain rotating frame ring and a strobe decoded from the
wrong phase (1); a read grant in the scrub slot and a write grant without
the write slot (2); a stage skipped and a lost stage-C snoop in the
pipeline, and ``rd_valid`` raised for scrub results (3); the queue kill
removed and the stage-S snoop lost (4, also with the helper invariants
removed); a read without the range check and a read command with write
enable (5); corrections taken for any nonzero syndrome (6). Properties 7
and 8 fail on the RTL before the revision that mended them, in which the
address loaded the selected source's address with or without its enable
and client read tokens always carried ``wb_ok``: the base case of 7 fails at
step 4 (a write slot without a request puts ``wr_addr`` on ``mem_addr``
with ``mem_en`` low), at ``FRAME_LEN`` 4 and 5; a bounded check of 8 to depth 45, with the
helper invariants left out, fails at step 27 (``FRAME_LEN`` 4) and 32
(``FRAME_LEN`` 5), with ``TMR_CTRL`` 1 and 0, where a read granted in B-2
finds a correction that is written back after B over the word the
initialization wrote; its prove tasks there fail on ``h_watch_count_exact``.
A base case of 24 steps cannot reach the end of an initialization at
``DEPTH`` 5, hence the deeper bounded check.

Implementation
==============

sky130hd, one clock at 50 MHz (20 ns period), slow (ss, 100 C, 1.60 V) and
fast (ff, -40 C, 1.95 V) corners, ``sky130_fd_sc_hd__buf_4`` driving every
input and 15 fF on every output (``flow/``). Every port but ``clk`` has a
maximum delay for setup (30 % of the period on the client ports and the
memory outputs, 50 % on ``mem_rdata``, the macro's access time) and a
minimum delay for hold:

======================  ===========  ==========  ==================================
ports                   setup (max)  hold (min)  reason of the minimum
======================  ===========  ==========  ==================================
every client input,     6 ns         0 ns        the drivers' minimum
``rst_n`` included                               clock-to-output, not known
                                                 (neighbours not named)
``mem_rdata``           10 ns        0 ns        the SRAM macro's minimum
                                                 clock-to-output, not known (macro
                                                 not named)
``mem_en``,             6 ns         +0.052 ns   minus the SRAM macros' hold
``mem_we``,                                      requirement, -0.052 ns
``mem_addr``,                                    (``sram_1rw1r_32_256_8``; given at
``mem_wdata``                                    the typical point only, 1.8 V and
                                                 25 C)
every other output      6 ns         -0.901 ns   minus the largest hold requirement
                                                 of sky130hd's rising-edge
                                                 flip-flops (``dfstp_2``, slow
                                                 corner; 0.039 ns at the fast
                                                 corner)
======================  ===========  ==========  ==================================

The flow repairs hold to a margin of 0.1 ns (``HOLD_SLACK_MARGIN``), which
covers the change from the estimated parasitics of the repair to the routed
ones.

One layout run at the defaults, ``make pnr-nibble_scrub``:

================================  ============================================
figure                            value
================================  ============================================
``flow/pnr_check.py``             PASS
routed nets                       3,924, none unrouted
router DRC violations             0
setup slack, slow / fast          +3.172 ns / +6.026 ns
hold slack, slow / fast           +0.610 ns / +0.116 ns
cells (without fill cells)        5,202, of them 1,357 tap cells and 655 delay
                                  cells
flops                             730 (492 with reset or set, 238 without)
worst setup path (slow and fast)  ``rd_req`` -> ``rd_gnt``
================================  ============================================

The worst setup path at both corners is the combinational grant from
``rd_req`` to ``rd_gnt``: ``rd_req`` may change at the edge and ``rd_gnt``
must hold 1.0 ns after it at the fast corner (0.901 ns plus the hold
uncertainty), so the hold repair put delay cells on it, and at the slow
corner it arrives at 10.33 ns against 13.50 ns required. In the same run's
routed design (its netlist, constraints and extracted parasitics read into
OpenSTA), the worst hold path from ``mem_rdata``, into the C-stage capture
flops, has +0.347 ns at the fast corner, and from ``wr_addr``, into the
memory address register, +0.223 ns.

==========================================
spec_hist: energy-spectrum histogrammer
==========================================

.. contents::
   :local:
   :depth: 1

Overview
========

spec_hist makes the instrument's energy spectrum. It takes one event per
cycle, a ``VALUE_W``-bit energy value (for example isqrt's root), maps it to
one of ``NUM_BINS`` bins and adds one to that bin's counter. Counters live in
two external SRAM banks, one per integration period: while one bank
accumulates, the other is streamed out and cleared. Every counter is stored
with a Hsiao SEC-DED code, corrected on every read and rewritten on every
increment. A lost, doubled or misplaced count is data corruption: the
accumulation pipeline therefore takes one event per cycle for any sequence
of bins, resolving every read-after-write hazard by forwarding, never by a
stall. Control state is held in triple modular redundancy (TMR) with the
shared primitives ``ns_tmr_reg`` and ``ns_majority``.

::

   in_valid, in_value      bin_offset, bin_shift        period_end
   in_ready <-----+                |                          |
          +-------v----------------v--+  ctrl_map_ready_q  +--v-------------------+
          | sh_bin_map                |<-------------------| sh_bank_ctrl         |
          | value -> bin, underflow,  |  ctrl_all_bank_q   | INIT, CLEAR, ACCUM,  |--> acc_bank
          | overflow; token M         |                    | DRAIN, READOUT; bank |--> swap_pending
          +------+-----------------+--+                    | select, pending,     |--> tmr_err
                 | map_all_token_m |                       | late, period (TMR)   |
          +------v---------------+ |                       +--+-------+------+----+
          | sh_accum             | |   ctrl_cnt_*             |       |      ^ ro_ctrl_done_x
          | D, C, W, history H1  | +-------------------+      |       |      |
          | H2; Hsiao decode,    |                     |      |       |      |
          | +1 saturating,       | acc_all_result_c  +-v------v---+   | +----+----------------+
          | encode; hazard unit  |------------------>| sh_period_ |   | | sh_readout          |
          +--+------------+------+                   | cnt        |   | | header, bins, read- |
             |            |                          | two banks' |---->| and-clear; FIFO     |--> out_valid
             |            | acc_all_result_c         | counters   |   | | (TMR pointers)      |<-- out_ready
             |      +-----v---------+                +------^-----+   | |                     |--> out_data,
             |      | sh_err_report |--> corr_pulse,       |          | +--+-----------+------+    out_uncorr,
             |      +---------------+    uncorr_pulse,     +-------------+ ro_cnt_*   |           out_last
             |                           err_bank, err_bin            |               |
             | acc_mem_rd_m, acc_mem_wr_w       ctrl_mem_clear_q      |  ro_mem_rd_r, ro_mem_wr_x
          +--v------------------------------------------v--------------v---------------v--+
          | sh_mem_port: per-bank pin multiplexer (read port, write port of each bank)     |
          +------+--------------------------------------------------------------+----------+
                 | mem0_rd_*, mem0_wr_*                                        | mem1_rd_*, mem1_wr_*
          +------v------+  bank 0 SRAM, 1R1W, outside the block        +------v------+  bank 1
          +-------------+                                               +-------------+

One clock, ``clk`` (50 MHz). One reset, ``rst_n``, active low, asserted
asynchronously; its deassertion must be synchronous to ``clk`` and is
supplied by the system's reset controller (no synchronizer inside, as in
nibble_scrub). All inputs must be synchronous to ``clk``.

The Hsiao encoder and decoder are nibble_scrub's ``ns_hsiao_enc`` and
``ns_hsiao_dec`` with the code functions of ``ns_pkg`` (``check_width`` and
the H matrix), read through ``spec_hist.f``; nothing is copied.

Cycles
======

**Cycle t** is one clock period; "at the end of cycle t" is the rising edge
that closes it, and a register loaded there shows its new value in cycle
t+1. An input is *sampled in cycle t* at the edge that ends cycle t. **Cycle
0** is the cycle that ends with the first rising edge at which ``rst_n`` is
sampled high; during cycle 0 every register still holds its reset value.

An event is **accepted in cycle t** when ``in_valid`` and ``in_ready`` are
both high in cycle t.

Parameters
==========

================  ===========  ==================================================
name              default      rule
================  ===========  ==================================================
``VALUE_W``       16           2 to 32: width of ``in_value`` and
                               ``bin_offset``
``NUM_BINS``      1024         8 to 65536; need not be a power of two
``BIN_COUNT_W``   24           8 to 32: bits of one bin counter (the Hsiao
                               code needs 8 or more; a bin word has 32)
``TMR_CTRL``      1            1: triplicated control state with voters;
                               0: one copy
================  ===========  ==================================================

Derived widths:

==============  ==========================================  =========  ==========
name            value                                       default    reduced
==============  ==========================================  =========  ==========
``SHIFT_W``     ceil(log2(``VALUE_W``))                      4          4
``BIN_W``       ceil(log2(``NUM_BINS``))                     10         6
``CHECK_W``     SEC-DED minimum for ``BIN_COUNT_W``          6          5
                (``ns_pkg::check_width``)
``CODE_W``      ``BIN_COUNT_W + CHECK_W``                    30         13
``IDX_W``       ceil(log2(``HDR_WORDS + NUM_BINS + 1``))    11         6
==============  ==========================================  =========  ==========

An illegal parameter set stops elaboration with a message. The tests use two
sets: the defaults, and the reduced set ``VALUE_W`` = 10, ``NUM_BINS`` = 40,
``BIN_COUNT_W`` = 8, ``TMR_CTRL`` = 0 (a bin count that saturates after 255
events, a bin count that is not a power of two, no TMR).

Constants of ``sh_pkg``:

===================  ======  ====================================================
name                 value   meaning
===================  ======  ====================================================
``WORD_W``           32      readout word
``HDR_WORDS``        8       header words before the bins
``HDR_MARK``         0xA5    bits [31:24] of header word 0
``PERIOD_W``         16      period number, wraps
``HDR_COUNT_W``      32      live, events, underflow, overflow, saturated
``ERR_COUNT_W``      16      each error count
``ACC_DEPTH``        4       acceptance to write pins, in cycles
``FWD_DEPTH``        3       writes the hazard unit forwards from
``DRAIN_CYCLES``     4       cycles in DRAIN (= ``ACC_DEPTH``)
``RO_FIFO_DEPTH``    4       readout output FIFO entries
===================  ======  ====================================================

The readout's latency, ``RO_LATENCY`` = 4 cycles from the first READOUT
cycle to the first ``out_valid``, follows from its stages (see Readout
stream).

Ports
=====

=====================  =====  =================  ===============  ==============================================
port                   dir    width              reset value      meaning
=====================  =====  =================  ===============  ==============================================
``clk``                in     1                                   the one clock
``rst_n``              in     1                                   asynchronous assert, synchronous release
``in_valid``           in     1                                   an event is offered
``in_ready``           out    1                  0                high in ACCUM, DRAIN and READOUT; low in
                                                                  reset, INIT and CLEAR
``in_value``           in     ``VALUE_W``                         the event's energy value
``bin_offset``         in     ``VALUE_W``                         value of bin 0's lower edge (from cfg_bank)
``bin_shift``          in     ``SHIFT_W``                         log2 of the bin width (from cfg_bank)
``period_end``         in     1                                   strobe: end the current period; every cycle
                                                                  it is high counts as one strobe
``out_valid``          out    1                  0                a readout word is offered
``out_ready``          in     1                                   the consumer takes it
``out_data``           out    32                 0                readout word; 0 while ``out_valid`` is low
``out_uncorr``         out    1                  0                the bin word had a double error (beside
                                                                  ``out_data``); 0 for header words and
                                                                  while ``out_valid`` is low
``out_last``           out    1                  0                the last bin word of a readout; 0 while
                                                                  ``out_valid`` is low
``mem0_rd_en``         out    1                  0                bank 0 read port: read ``mem0_rd_addr``
``mem0_rd_addr``       out    ``BIN_W``          0                0 while ``mem0_rd_en`` is low
``mem0_rd_data``       in     ``CODE_W``                          the word read, in the cycle after the read
``mem0_wr_en``         out    1                  0                bank 0 write port: write at the end of the cycle
``mem0_wr_addr``       out    ``BIN_W``          0                0 while ``mem0_wr_en`` is low
``mem0_wr_data``       out    ``CODE_W``         0                codeword; 0 while ``mem0_wr_en`` is low
``mem1_*``             \-     \-                 \-               bank 1, the same six pins
``corr_pulse``         out    1                  0                the accumulation path corrected a single error
``uncorr_pulse``       out    1                  0                the accumulation path found a double error
``err_bank``           out    1                  0                bank of the last pulse (held between pulses)
``err_bin``            out    ``BIN_W``          0                bin of the last pulse (held between pulses)
``acc_bank``           out    1                  0                the accumulating bank
``swap_pending``       out    1                  0                a ``period_end`` is held (late swap)
``tmr_err``            out    1                  0                replicas disagreed in the previous cycle
=====================  =====  =================  ===============  ==============================================

A codeword holds the count in bits ``[BIN_COUNT_W-1:0]`` and check bit k in
bit ``BIN_COUNT_W + k``, as nibble_scrub's code does. The all-zero codeword
is the code of count 0, so a cleared word is a valid zero.

The read and write pins come from the block's registers through a
multiplexer (``sh_mem_port``), with no path from an input. ``in_ready``,
``out_valid``, ``acc_bank`` and ``swap_pending`` come from TMR voters;
``out_data`` from the FIFO storage through its read multiplexer.

Memory
======

Each bank is one external synchronous SRAM with one read port and one write
port (1R1W; the sky130 1rw1r macros fit, their rw port as the write port),
``NUM_BINS`` words of ``CODE_W`` bits:

* **Read:** with ``memN_rd_en`` high in cycle t, the word at
  ``memN_rd_addr`` is sampled at the end of cycle t and is on
  ``memN_rd_data`` in cycle t+1 (one-cycle read). ``memN_rd_data`` is not
  used in any other cycle. The block loads it into a register at the end of
  cycle t+1, with nothing but the bank multiplexer before that register,
  and decodes it in the next cycle: the sky130 macros drive their read data
  only after the falling edge of their clock, half a period into cycle t+1
  (see Implementation).
* **Write:** with ``memN_wr_en`` high in cycle t, ``memN_wr_data`` is written
  at ``memN_wr_addr`` at the end of cycle t; a read sampled at the end of
  cycle t+1 or later returns it.
* **Same address in the same cycle:** the block never uses the data of a
  read that is sampled at the same edge as a write to the same address (the
  hazard unit forwards instead). The bench's model may return anything for
  it.

The block never reads or writes an address at or above ``NUM_BINS``. Bank
roles: the **accumulating bank** (``acc_bank``) takes the counts; the other
is the **readout bank**.

Bin mapping
===========

``sh_bin_map``, in the cycle t in which an event is accepted, from
``in_value``, ``bin_offset`` and ``bin_shift`` as they are in cycle t:

* ``in_value < bin_offset``: **underflow**;
* otherwise ``scaled = (in_value - bin_offset) >> bin_shift`` (a logical
  shift of the ``VALUE_W``-bit difference; a shift of ``VALUE_W`` or more
  gives 0); ``scaled >= NUM_BINS``: **overflow**;
* otherwise **in range**, ``bin = scaled``.

The result is a **token** ``{valid, bank, kind, bin}`` in register M in cycle
t+1, ``bank`` being ``acc_bank`` of cycle t. Underflow and overflow tokens
are counted and go no further; only in-range tokens read and write a bank.

Accumulation pipeline
=====================

``sh_accum``. Every stage advances every cycle; nothing stalls. An event
accepted in cycle t:

::

   cycle   t          t+1            t+2               t+3                 t+4              t+5
          +--------+ +------------+ +---------------+ +-----------------+ +--------------+
          | A      | | M          | | D             | | C               | | W            |
          | accept |-| token      |-| token;        |-| token; Hsiao    |-| bank, bin,   |--> RAM holds
          | bin map| | read pins: | | rd_data pins  | | decode; base =  | | codeword:    |    the new count
          |        | | rd_en,     | | into C's raw  | | forward or RAM; | | write pins   |    from t+5
          |        | | rd_addr    | | word; hazard  | | +1 sat. or      | | history H1,  |
          |        | |            | | compare       | | restart 1;      | | H2 shift on  |
          |        | |            | | against C,W,H1| | Hsiao encode    | |              |
          +--------+ +------------+ +---------------+ +-----------------+ +--------------+
   counted:          events, under-                   saturated, corr-   corr_pulse /
                     flow, overflow                   ected, uncorrect-  uncorr_pulse
                     (end of t+1)                     able (end of t+3)  in cycle t+4

Registers, per stage (``_m``, ``_d``, ``_c``, ``_w``, ``_h1``, ``_h2``):

=========  ======================================  =================================================
register   fields                                   loaded
=========  ======================================  =================================================
M          valid, bank, kind, bin                  in ``sh_bin_map``, every cycle (valid = accepted)
D          valid (in range), bank, bin             every cycle from M
C          valid, bank, bin, forward select (3,    every cycle from D: the word on the read pins
           one-hot or zero), raw word              of the token's bank as it is (``CODE_W``,
           (``CODE_W``)                            undecoded) and the hazard unit's select
W          valid, bank, bin, codeword              every cycle: the result of C
H1         valid, bank, bin, count                 every cycle from W
H2         count                                   every cycle from H1 (its bank and bin were
                                                   compared while it was in H1)
=========  ======================================  =================================================

**Pipeline depth** ``ACC_DEPTH`` = 4: the write of an event accepted in cycle
t is on the write pins in cycle t+4 and is in the RAM at the end of cycle
t+4. A read whose address is on the pins in cycle t+5 or later returns the
new count; the count is **visible in the RAM from cycle t+5**.

**Stage C** decodes the raw word (syndrome, correction, status) and
computes, from its base count ``base``:

* if the decoder found a double error and the base came from the RAM: the
  bin **restarts at one**; uncorrectable;
* else if ``base`` is ``2**BIN_COUNT_W - 1``: the count stays there;
  saturated (the event is not added);
* else ``base + 1``.

Independently of the last two cases, the outcome is **corrected** if the
base came from the RAM and the word had a single error: a single error in a
saturated bin is corrected, written back at the maximum, reported with
``corr_pulse`` and counted in header word 6, and the event is counted as
saturated. Uncorrectable excludes the other two flags.

The new count is encoded and loaded into W; W drives the write pins of its
bank in the next cycle. Every in-range token writes, a saturated one too.

Hazard unit
===========

A token X accepted in cycle t reads the RAM at the end of cycle t+1. An
earlier token Y of the same bank and bin, accepted d cycles before X, writes
at the end of cycle t+4-d. The RAM word X reads holds Y's count only if
``t+4-d < t+1``, that is d >= 4. For d = 1, 2, 3 X must take Y's count
from the pipeline: at X's stage C (cycle t+3), Y is in W (d = 1), H1
(d = 2) or H2 (d = 3).

The hazard unit compares, in stage D, X's bank and bin with those of the
valid tokens in C, W and H1 (which are in W, H1 and H2 in the next cycle)
and registers a one-hot select into C: the **nearest match wins** (W over
H1 over H2), because each write already holds every earlier count of its
bin. With no match the base is the RAM word, corrected. A token that takes
a forwarded count ignores the RAM word altogether, an error in it included:
that word is stale, and Y's write replaces it at or after X's read.

=============================================  ========================================================
case                                           what the hazard unit does
=============================================  ========================================================
same bin, same bank, every cycle               every token forwards from W (d = 1): one count added
                                               per event, one write per cycle
bin repeating at distance d = 1                forward from W
d = 2                                          forward from H1
d = 3                                          forward from H2; X's read collides with Y's write
                                               (same edge): read data ignored
d = 4                                          from the RAM (Y written at the end of cycle t, X
                                               reads at the end of t+1)
d = 5, 6 (up to depth + 2) and beyond          from the RAM
several earlier tokens of the bin in flight    the nearest: it already holds the others' counts
two banks across a swap, same bin              bank differs: no match, each from its own bank's RAM;
                                               the banks never share a word
an error in the RAM word of a bin in flight    X forwards: the word is ignored, not reported; Y's
(X forwards)                                   write overwrites it
an error in the RAM word, no match             corrected (report, count + 1) or restart at one
                                               (report)
an error in the word just written (d >= 4)     seen by the next reader from the RAM, as above
underflow or overflow token                    no read, no write, never matched
=============================================  ========================================================

So every accepted event is counted exactly once in its bin (or in the
saturated, underflow or overflow count), at one event per cycle for any
bin sequence.

Periods and bank roles
======================

``sh_bank_ctrl`` holds one TMR register: state, ``acc_bank``, ``pending``,
``late``, ``ptr`` (``BIN_W`` bits) and ``period`` (``PERIOD_W`` bits).

============  ==========  ================================================================
state         code        behaviour
============  ==========  ================================================================
``INIT``      3'b000      reset state, one cycle; next CLEAR, ``ptr`` = 0
``CLEAR``     3'b001      both banks' write pins write the zero codeword at ``ptr``;
                          ``ptr`` + 1; after ``ptr`` = ``NUM_BINS - 1``: ACCUM, ``ptr`` = 0
``ACCUM``     3'b010      accumulate in ``acc_bank``; the readout bank is free (cleared)
``DRAIN``     3'b011      the old bank's tokens finish; ``ptr`` counts down from
                          ``DRAIN_CYCLES - 1``; after 0: READOUT
``READOUT``   3'b100      ``sh_readout`` streams and clears the readout bank; when its
                          last word is taken: ACCUM
illegal       3'b101,     **safe state: INIT**, every field at its reset value: the clear
              3'b110,     of both banks restarts, as after reset
              3'b111
============  ==========  ================================================================

In CLEAR, a ``ptr`` at or above ``NUM_BINS`` also goes to INIT; in DRAIN, a
``ptr`` above ``DRAIN_CYCLES - 1`` is reloaded with ``DRAIN_CYCLES - 1``.
Both take an upset the voters cannot outvote (two replicas, or
``TMR_CTRL`` = 0). In ACCUM and READOUT ``ptr`` is not used.

**Swap.** In an ACCUM cycle with ``period_end`` high or ``pending`` set, the
banks swap at the end of that cycle: ``acc_bank`` flips, ``period`` + 1,
``late`` takes ``pending``, ``pending`` clears, the state goes to DRAIN. Events
accepted in the swap cycle count in the old bank; events from the next cycle
in the new one. Tokens in flight carry their bank and finish in it.

**Held swap.** A ``period_end`` in INIT, CLEAR, DRAIN or READOUT sets
``pending`` (``swap_pending`` shows it from the next cycle); further strobes
while it is set are absorbed. The current period goes on; in the first ACCUM
cycle the swap happens at its end, with ``late`` = 1 in the header of the
period that was prolonged. A strobe in the last READOUT cycle is held as
well, so its swap comes at the end of the next (ACCUM) cycle.

**After reset**, INIT in cycle 0, CLEAR in cycles 1 to ``NUM_BINS`` (bin k of
both banks written with zero in cycle k+1), ACCUM from cycle
``NUM_BINS + 1``: ``in_ready`` is low for the first ``NUM_BINS + 1`` cycles.
Period 0 accumulates in bank 0. A ``period_end`` during INIT or CLEAR is held:
period 0 then ends after its first cycle, late, and may hold the one event
of that cycle.

Timeline of one swap at the end of cycle n (no back-pressure, ``H`` =
``HDR_WORDS``, ``B`` = ``NUM_BINS``):

======================  ==========================================================
cycle                   what happens
======================  ==========================================================
n                       ACCUM, ``period_end`` (or ``pending``); events of cycle n
                        go to the old bank
n+1 ... n+4             DRAIN: the old bank's last writes (token of cycle n writes
                        in n+4); its counters complete by the end of n+3
n+5                     READOUT: first word issued
n+9 ... n+8+H+B         ``out_valid``, word w in cycle n+9+w
n+9+H+B                 ACCUM: the next ``period_end`` is taken at once
======================  ==========================================================

Period counters
===============

``sh_period_cnt`` holds one set of counters per bank, for the period that
bank accumulates. A set counts the tokens that carry its bank, so counts of
events in flight land in the right period after a swap.

=================  ========  ========================================================
counter            bits      counts (saturating at all ones)
=================  ========  ========================================================
live               32        cycles in ACCUM, DRAIN or READOUT with the bank
                             accumulating (the swap cycle belongs to the old period)
events             32        accepted events, underflow and overflow included
underflow          32        underflow events
overflow           32        overflow events
saturated          32        in-range events whose bin was already at its maximum
acc corrected      16        single errors corrected by the accumulation path
acc uncorrectable  16        double errors found by the accumulation path (restarts)
=================  ========  ========================================================

Events, underflow and overflow count at the end of the M cycle (t+1);
saturated and the two error counts at the end of the C cycle (t+3); live at
the end of the cycle it counts. At the end of a swap cycle the new
accumulating bank's set is cleared (it was read out before). In INIT and
CLEAR (and in the cycle of an illegal state code) both sets are held at
zero.

Two more counters, single, count the readout path's errors: **ro
corrected** and **ro uncorrectable**, 16 bits each, saturating, counted when
a bin word is decoded. Since the header precedes the bins, a readout's
errors cannot go into its own header: they go into header word 7 of the
**next** readout (of the other bank, the next period). They are cleared when
header word 7 is formed, and held at zero in INIT and CLEAR. The first
readout after reset reports zero; the errors of the last readout before a
reset are never reported.

Readout stream
==============

``sh_readout`` streams the readout bank while the state is READOUT: words
0 to ``HDR_WORDS + NUM_BINS - 1``, header first, on a 32-bit valid/ready
output. ``out_valid`` stays high, with ``out_data``, ``out_uncorr`` and
``out_last`` unchanged, until ``out_ready``; a word is taken in a cycle with
both high.

=====  =============  =========================================================
word   bits           field
=====  =============  =========================================================
0      [31:24]        ``HDR_MARK`` = 0xA5
       [23:17]        0
       [16]           late: the swap that ended this period was held
       [15:0]         period number (0 is the first period after reset; wraps)
1      [31:0]         live cycles
2      [31:0]         events
3      [31:0]         underflow
4      [31:0]         overflow
5      [31:0]         saturated
6      [31:16]        accumulation-path corrected errors of this period
       [15:0]         accumulation-path uncorrectable errors of this period
7      [31:16]        readout-path corrected errors of the previous readout
       [15:0]         readout-path uncorrectable errors of the previous readout
8+k    [31:C]         0, with C = ``BIN_COUNT_W``
       [C-1:0]        count of bin k, corrected; with a double error the data
                      bits as read, uncorrected, and ``out_uncorr`` = 1
=====  =============  =========================================================

``out_last`` is high with word ``HDR_WORDS + NUM_BINS - 1`` only;
``out_uncorr`` is 0 on header words.

**Read pipeline.** A word is *issued* in cycle c (the issue index steps)
and passes three stages:

::

   cycle   c           c+1              c+2                  c+3                   c+4
          +---------+ +--------------+ +------------------+ +-------------------+
          | issue   | | R            | | X                | | Y                 |
          | index   |-| bin word:    |-| bin word:        |-| header word formed|--> out_valid,
          | steps   | | read pins of | | rd_data into Y's | | from the counters,| out_data ...
          |         | | the readout  | | raw word; zero   | | or bin word       |
          |         | | bank         | | codeword on the  | | decoded; readout  |
          |         | |              | | write pins (read-| | errors counted;   |
          |         | |              | | and-clear)       | | pushed into FIFO  |
          +---------+ +--------------+ +------------------+ +-------------------+

* **R** (cycle c+1): a bin word's read is on the readout bank's read pins.
* **X** (cycle c+2): the word on ``rd_data`` is loaded into Y's raw word
  register at the end of the cycle, undecoded; the bin's
  **read-and-clear** write, the zero codeword at that address, is on the
  bank's write pins in the same cycle.
* **Y** (cycle c+3): a header word is formed from the counters; a bin word
  is decoded from the raw word, and its readout error, if any, counted at
  the end of the cycle. The word is pushed into the output FIFO
  (``RO_FIFO_DEPTH`` = 4 entries) at the end of c+3; ``out_valid`` with it
  from c+4.

A word is issued in a READOUT cycle when words are left and ``count -
taken + in_R + in_X + in_Y < RO_FIFO_DEPTH`` (``count`` the FIFO's words,
``taken`` 1 if a word is taken in this cycle): nothing issued ever waits
for room, and with one word taken per cycle the three stages and the head
of the FIFO fill its four entries exactly, so a word is issued in every
cycle.

**Readout time.** The first word is issued in the first READOUT cycle (n+5
after a swap at the end of n) and is offered from n+9 (``RO_LATENCY`` = 4).
From then on ``out_valid`` stays high until the last word is taken; with
``out_ready`` always high one word is taken per cycle and the whole bank,
header included, takes ``HDR_WORDS + NUM_BINS`` cycles (1032 at the
defaults, 20.64 us at 50 MHz). Each cycle with ``out_valid`` high and
``out_ready`` low adds exactly one cycle; the FIFO and the issue rule
create no other gap. Swap to ACCUM: ``DRAIN_CYCLES + RO_LATENCY + HDR_WORDS
+ NUM_BINS + stalls + 1`` cycles.

READOUT ends at the end of the cycle in which the last word is taken; the
readout state then holds at idle (index 0, nothing in flight, FIFO empty)
while the state is not READOUT. Leaving READOUT any other way (reset, an
illegal state) drops the words still in the FIFO: ``out_valid`` falls
without a handshake.

Error reports
=============

``sh_err_report`` registers the accumulation path's results of stage C: for
a token accepted in cycle t, ``corr_pulse`` or ``uncorr_pulse`` is high for
one cycle in cycle t+4, with ``err_bank`` and ``err_bin`` of its bank and
bin in the same cycle (they keep their value until the next pulse). A token
that forwards never pulses. The readout path does not pulse: its errors are
flagged with ``out_uncorr`` and counted in the next header.

Triple modular redundancy
=========================

With ``TMR_CTRL`` = 1 each register below is an ``ns_tmr_reg``: three
replicas, one voter per replica. Both registers are enabled in every cycle:
one next state, computed from voter 0, is loaded into all replicas, so an
upset replica is rewritten at the next edge (the register's own refresh arm,
for cycles without enable, is never used here). A single upset in one
replica, at any cycle, leaves every port cycle for cycle unchanged except
``tmr_err``, which is high in the next cycle (registered OR of every
register's disagreement, in ``sh_bank_ctrl``).

============================  ============  ===============  ====================================
register                      unit          instance         bits per replica
============================  ============  ===============  ====================================
bank control                  sh_bank_ctrl  ``u_ctrl_tmr``   state (3), ``acc_bank``, ``pending``,
                                                             ``late``, ``ptr`` (``BIN_W``),
                                                             ``period`` (16): 32 at the defaults
readout control               sh_readout    ``u_ro_tmr``     issue index, R, X and Y valid and
                                                             index (``IDX_W`` each index), FIFO
                                                             write and read pointers (3 each):
                                                             53 at the defaults
============================  ============  ===============  ====================================

In the readout control a FIFO count (write minus read pointer) above 4 sets
the read pointer to the write pointer (FIFO emptied); an issue index above
``HDR_WORDS + NUM_BINS`` counts as all issued; a stage index at or above
that is dropped. Unit instances in ``spec_hist``: ``u_bin_map``,
``u_accum``, ``u_bank_ctrl``, ``u_period_cnt``, ``u_readout``,
``u_err_report``, ``u_mem_port``.

Unprotected registers (data), and what one upset in one of them does:

=============================  ================================================================
register                       effect of one upset
=============================  ================================================================
M valid                        an event lost or a phantom event (events count and one bin off
                               by one)
M bank, kind, bin              one event counted in the wrong bank, class or bin
D valid, bank, bin             one count lost, added, or put into the wrong bank or bin (with its
                               read from another word)
C raw word                     a single error that stage C's decoder corrects (reported and
                               counted, the count right); with an error already in the word, a
                               double error (restart at one); none if the token forwards
C forward select               one event takes a wrong base (the RAM word or another write), or
                               a report missed or made by the wrong base's errors
W codeword                     one bin written with a single-bit error: corrected by its next
                               read, unless a token forwards the flipped count in the next three
                               cycles (then a wrong count, undetected)
W valid, bank, bin             one write lost or to the wrong word
H1, H2                         a wrong count only if a token forwards from it
period counters                one header field wrong (by the flipped bit's weight)
readout error counters         header word 7 wrong
readout Y raw word             a single error that Y's decoder corrects (counted in the next
                               header, the word right); with an error already in the word, the
                               word flagged uncorrectable
readout FIFO storage           one output word, flag or ``out_last`` wrong
error report registers         one spurious or lost pulse, or a wrong ``err_bank``/``err_bin``
``tmr_err`` register           one spurious ``tmr_err`` pulse
=============================  ================================================================

A RAM word is protected by its code: one upset is corrected where it is read
(accumulation or readout), two are detected.

Reset
=====

``rst_n`` low clears at once: the bank control (INIT, bank 0, nothing
pending, period 0), the readout control, the token valid bits of M, D, C,
W, H1 and H2, both period counter sets, the readout error counters, the
error report registers and ``tmr_err``. All outputs take their reset values
asynchronously. The token fields, counts and codewords of the pipeline and
the readout FIFO storage are not reset; nothing reads them before they are
written. Both banks' contents are unknown after power-up; CLEAR zeroes them.
A reset in any state discards the period and the readout in progress.

The RAM pins are decoded from the pipeline's registers with their enables
(address and data zero while the enable is low), so when ``rst_n`` falls the
write enables and the write addresses and data all change at once. A RAM
that samples its pins at the next rising edge may then store a write cut
short by the assertion at another bin, or a mix of codewords. That cannot
outlive the reset: INIT and CLEAR follow every reset and write the zero
codeword to every bin of both banks before the first event is accepted,
and no bin is read before CLEAR has written it. The block therefore keeps
the pins combinational from its registers (one cycle less from acceptance
to the RAM) instead of holding the addresses through the assertion, as
nibble_scrub must, whose memory contents survive reset.

Units and interfaces
====================

Each unit is one module in ``rtl/spec_hist/``. Between units, signals are
named ``source_destination_meaning_stage``: units ``map``, ``acc``, ``rep``
(error report), ``ctrl``, ``cnt``, ``ro``, ``mem``, or ``all`` for several
destinations; stages ``a`` (combinational in the acceptance or decision
cycle), ``m``, ``c``, ``w`` (accumulation registers), ``r``, ``x``, ``y``
(readout stages), ``q`` (state with no pipeline stage).

==============  ================================================================
unit            function
==============  ================================================================
sh_pkg          constants, states, header layout, packed structs (``sh_types``)
sh_bin_map      value to bin, underflow and overflow; register M
sh_accum        stages D, C, W, H1, H2; read data register, Hsiao decode,
                increment, encode; hazard unit
sh_bank_ctrl    bank roles, swap, held swap and late flag, CLEAR, DRAIN, period
                number (TMR); ``tmr_err``
sh_period_cnt   per-bank period counters and the readout error counters
sh_readout      header and bin words, read-and-clear, output FIFO (TMR
                control)
sh_err_report   ``corr_pulse``, ``uncorr_pulse``, ``err_bank``, ``err_bin``
sh_mem_port     per-bank multiplexer of the read and write pins
spec_hist       top, wiring only, parameter checks
==============  ================================================================

Types (``sh_types#(NUM_BINS, BIN_COUNT_W)``):

==================  ======================================================================
type                fields
==================  ======================================================================
``token_t``         ``valid``, ``bank``, ``kind`` (``bin_kind_e``: ``KIND_IN_RANGE`` = 0,
                    ``KIND_UNDERFLOW`` = 1, ``KIND_OVERFLOW`` = 2), ``bin`` (``BIN_W``)
``rd_cmd_t``        ``en``, ``bank``, ``addr`` (``BIN_W``)
``wr_cmd_t``        ``en``, ``bank``, ``addr`` (``BIN_W``), ``codeword`` (``CODE_W``)
``clear_cmd_t``     ``en``, ``addr`` (``BIN_W``): a write to both banks
``acc_result_t``    ``valid``, ``bank``, ``bin``, ``saturated``, ``corrected``,
                    ``uncorrectable``: stage C's outcome; uncorrectable comes alone,
                    corrected may come with saturated
==================  ======================================================================

The TMR registers' structs are local to their units: ``ctrl_state_t`` in
``sh_bank_ctrl`` (``state`` of type ``sh_state_e``, ``acc_bank``,
``pending``, ``late``, ``ptr`` of ``BIN_W`` bits, ``period`` of 16) and
``ro_state_t`` in ``sh_readout`` (``issue_idx``, ``rd_valid``, ``rd_idx``
for R, ``cap_valid``, ``cap_idx`` for X, ``dec_valid``, ``dec_idx`` for Y,
``IDX_W`` bits each index, ``fifo_wr``, ``fifo_rd``, 3 bits each), packed in
that order, first field in the top bits.

In ``sh_pkg`` itself: ``hdr_counts_t`` (``live``, ``events``, ``underflow``,
``overflow``, ``saturated``: 32 each; ``acc_corr``, ``acc_uncorr``,
``ro_corr``, ``ro_uncorr``: 16 each), ``ro_err_t`` (``corrected``,
``uncorrectable``), ``ro_word_t`` (``data`` 32, ``uncorr``, ``last``).

Ports of the units (clock and reset omitted; all units have ``clk`` and
``rst_n`` except ``sh_mem_port``, which is combinational):

=================  ==========================  =====  ================  =========================================
unit               port                        dir    type              meaning
=================  ==========================  =====  ================  =========================================
sh_bin_map         ``in_valid``                in     1
                   ``in_value``                in     ``VALUE_W``
                   ``bin_offset``              in     ``VALUE_W``
                   ``bin_shift``               in     ``SHIFT_W``
                   ``ctrl_map_ready_q``        in     1                 ``in_ready``
                   ``ctrl_all_bank_q``         in     1                 ``acc_bank``
                   ``map_all_token_m``         out    ``token_t``       register M
sh_accum           ``map_all_token_m``         in     ``token_t``       register M
                   ``mem0_rd_data``            in     ``CODE_W``
                   ``mem1_rd_data``            in     ``CODE_W``
                   ``acc_mem_rd_m``            out    ``rd_cmd_t``      read of M's in-range token
                   ``acc_mem_wr_w``            out    ``wr_cmd_t``      register W
                   ``acc_all_result_c``        out    ``acc_result_t``  stage C's outcome (before the edge)
sh_err_report      ``acc_all_result_c``        in     ``acc_result_t``
                   ``corr_pulse`` ...          out                      the four report ports
                   ``err_bin``
sh_bank_ctrl       ``period_end``              in     1
                   ``ro_ctrl_done_x``          in     1                 last word taken in this cycle
                   ``ro_ctrl_mismatch_q``      in     1                 readout control replicas disagree
                   ``ctrl_map_ready_q``        out    1                 also ``in_ready``
                   ``ctrl_all_bank_q``         out    1                 also ``acc_bank``
                   ``ctrl_cnt_swap_a``         out    1                 the banks swap at the end of this cycle
                   ``ctrl_cnt_live_q``         out    1                 ACCUM, DRAIN or READOUT
                   ``ctrl_cnt_hold_q``         out    1                 INIT, CLEAR or an illegal code: counters
                                                                        held at zero
                   ``ctrl_ro_active_q``        out    1                 READOUT
                   ``ctrl_ro_bank_q``          out    1                 the readout bank, not ``acc_bank``
                   ``ctrl_ro_period_q``        out    16                number of the period being read out
                   ``ctrl_ro_late_q``          out    1                 its late flag
                   ``ctrl_mem_clear_q``        out    ``clear_cmd_t``   CLEAR's write
                   ``swap_pending``            out    1
                   ``tmr_err``                 out    1
sh_period_cnt      ``map_all_token_m``         in     ``token_t``
                   ``acc_all_result_c``        in     ``acc_result_t``
                   ``ctrl_all_bank_q``         in     1                 ``acc_bank``
                   ``ctrl_cnt_swap_a``         in     1
                   ``ctrl_cnt_live_q``         in     1
                   ``ctrl_cnt_hold_q``         in     1
                   ``ro_cnt_err_y``            in     ``ro_err_t``      readout-path error of the word in Y
                   ``ro_cnt_clear_y``          in     1                 header word 7 formed
                   ``cnt_ro_counts_q``         out    ``hdr_counts_t``  the readout bank's set and the readout
                                                                        error counters
sh_readout         ``ctrl_ro_active_q``        in     1
                   ``ctrl_ro_bank_q``          in     1                 readout bank (not ``acc_bank``)
                   ``ctrl_ro_period_q``        in     16
                   ``ctrl_ro_late_q``          in     1
                   ``cnt_ro_counts_q``         in     ``hdr_counts_t``
                   ``mem0_rd_data``            in     ``CODE_W``
                   ``mem1_rd_data``            in     ``CODE_W``
                   ``out_ready``               in     1
                   ``out_valid`` ...           out                      the four stream outputs
                   ``out_last``
                   ``ro_mem_rd_r``             out    ``rd_cmd_t``      read of the bin word in R
                   ``ro_mem_wr_x``             out    ``wr_cmd_t``      read-and-clear write of the bin in X
                   ``ro_cnt_err_y``            out    ``ro_err_t``
                   ``ro_cnt_clear_y``          out    1
                   ``ro_ctrl_done_x``          out    1
                   ``ro_ctrl_mismatch_q``      out    1
sh_mem_port        ``acc_mem_rd_m``            in     ``rd_cmd_t``
                   ``ro_mem_rd_r``             in     ``rd_cmd_t``
                   ``acc_mem_wr_w``            in     ``wr_cmd_t``
                   ``ro_mem_wr_x``             in     ``wr_cmd_t``
                   ``ctrl_mem_clear_q``        in     ``clear_cmd_t``
                   ``mem0_*``, ``mem1_*``      out                      the read and write pins of both banks
=================  ==========================  =====  ================  =========================================

``sh_mem_port`` gives each port of each bank to at most one source: a read
port to the accumulation read of that bank or else the readout read; a
write port to CLEAR, else the accumulation write of that bank, else the
readout's clear write. Only after an illegal state (tokens still in flight
while CLEAR runs) do two sources meet; CLEAR then wins and the token's write
is dropped, which the clear makes harmless.

Assertions
==========

Bound checker modules (``rtl/spec_hist/chk/``) hold the concurrent
assertions; every simulation binds them with assertions on. The checkers
must hold:

* **Input handshake:** ``in_ready`` is high in every ACCUM, DRAIN and
  READOUT cycle and low otherwise; an upstream that drops ``in_valid`` or
  changes ``in_value`` before ``in_ready`` is flagged (a protocol violation
  of the source, as nibble_scrub flags a dropped request).
* **Output handshake:** ``out_valid`` with ``out_data``, ``out_uncorr`` and
  ``out_last`` held until ``out_ready``, except through a reset or out of an
  illegal state; ``out_data``, ``out_uncorr`` and ``out_last`` zero while
  ``out_valid`` is low; the first word offered ``RO_LATENCY`` cycles into
  READOUT.
* **Readout bank untouched:** no accumulation read or write of the bank in
  READOUT; only the readout's clear writes go to it.
* **One access per port:** at most one source on each read port and each
  write port of each bank per cycle; no address at or above ``NUM_BINS``.
* **Conservation:** for every bank and bin, the count in the RAM (decoded)
  plus the events of that bin in flight equals the checker's tally of
  accepted events, saturation and restarts accounted for; every write is
  the newest count of its bin plus one (or the maximum, or one).
* **Readout length:** every readout is exactly ``HDR_WORDS + NUM_BINS``
  words, header word 0 first with ``HDR_MARK``, ``out_last`` on the last
  word only; the zero write to a bin's address is on the write pins in the
  cycle its word is loaded from the read pins (X), and the word is decoded
  in the next cycle (Y).
* **Bank control:** one swap per ``period_end`` or pending; the period
  number steps by one per swap; ``in_ready`` low for exactly
  ``NUM_BINS + 1`` cycles after reset; no swap outside ACCUM.
* **TMR:** ``tmr_err`` high exactly in the cycle after a replica
  disagreement.

Formal proofs (by the tests' author, at reduced sizes): no count lost or
doubled through the hazard unit, no write into the readout bank, one
replica upset changes no output; each also a concurrent assertion.

Test plan and cover points
==========================

The model and benches in ``tests/spec_hist/`` are written from this
document by someone other than the designer; every output is compared with
the model in every cycle and every finished readout with a plain count of
its period's events. Cover points are in the bound checkers; ``make
coverage-spec_hist`` fails unless each is hit.

===========================================  =======================================================
feature (tests)                              cover points
===========================================  =======================================================
clear after reset from random state and RAM  ``c_offer_in_clear``, ``c_held_in_clear``
(``random_initial_state``,
``clear_from_random_ram``)
pipeline depth on the pins                   (compared in every cycle)
hazards (``same_bin_every_cycle``,           ``c_forward_from_w``, ``c_forward_from_h1``,
``bin_repeating_at_every_distance``,         ``c_forward_from_h2``, ``c_ram_at_distance_4``,
``forwarding_distances_across_swap``)        ``c_same_bin_three_in_flight``,
                                             ``c_read_write_collision``, ``c_same_bin_both_banks``
mapping at its limits, all bins once         ``c_underflow``, ``c_overflow``
saturation, a single error in a saturated    ``c_saturated``, ``c_corrected_saturated``
bin
periods (swap with events in flight, held    ``c_swap_in_flight``, ``c_held_in_drain``,
swap and late flag)                          ``c_held_in_readout``, ``c_held_in_last_readout_cycle``,
                                             ``c_strobe_absorbed``, ``c_late_swap``,
                                             ``c_late_readout``
readout with and without back-pressure       ``c_stall_header``, ``c_stall_bin``, ``c_last_held``,
(nine fixed ``out_ready`` patterns in        ``c_readout_done``
``readout_back_pressure_patterns``; every
field of the readout control against the
model in ``readout_control_fields``)
RAM upsets, single and double, bins in       ``c_acc_corrected``, ``c_acc_restart``,
flight among them                            ``c_ro_corrected``, ``c_ro_uncorrectable``,
                                             ``c_flagged_word``
single-bit upsets of the read data           ``c_acc_raw_upset_corrected``,
registers, stage C's and Y's raw words       ``c_acc_raw_upset_restart``, ``c_acc_raw_upset_forwarded``,
(``c_raw_word_upsets``,                      ``c_ro_raw_upset_corrected``, ``c_ro_raw_upset_flagged``
``ro_raw_word_upsets``)
single-replica upsets in every TMR bit,      ``c_ctrl_upset_in_clear``, ``c_ctrl_upset_in_accum``,
two replicas in different cycles             ``c_ctrl_upset_in_drain``, ``c_ctrl_upset_in_readout``,
                                             ``c_ro_upset_in_readout``
reset in every state                         ``c_reset_in_clear``, ``c_reset_in_readout``
random streams (uniform, narrow peak,        (throughput and counts compared)
bursts, dense repeats) at full rate and
with gaps
===========================================  =======================================================

Run without the checkers, since the checkers assume legal states or track
every word from the write pins: illegal states and pointers without TMR,
the period-number wrap, and saturation at ``BIN_COUNT_W`` 24 from a loaded
near-maximum word (the reduced build saturates for real with the checkers
on). Two source-side violations (a dropped and a changed offer) must stop
the run at ``a_in_valid_held``.

Implementation
==============

sky130hd, one clock at 50 MHz (20 ns period), slow (ss, 100 C, 1.60 V) and
fast (ff, -40 C, 1.95 V) corners, a ``buf_4`` driving every input, 15 fF
on every output; the bin RAMs are outside the block, so their read data is
an input and their address, enable and write data are outputs.
``flow/spec_hist/`` holds the settings and constraints. Every port but
``clk`` has a maximum delay for setup and a minimum delay for hold:

======================  ===========  ==========  ==================================
ports                   setup (max)  hold (min)  reason
======================  ===========  ==========  ==================================
every input but the     6 ns         0 ns        the drivers' minimum
RAMs' read data,                                 clock-to-output, not known
``rst_n`` included                               (neighbours not named)
``mem0_rd_data``,       17.834 ns    10.339 ns   the macros drive their read data
``mem1_rd_data``                                 after the falling edge of their
                                                 clock: half the period plus the
                                                 delay after that edge, the
                                                 largest and the smallest of the
                                                 kit's 1rw1r Liberty files
                                                 (7.834 ns in
                                                 ``sram_1rw1r_32_256_8`` at TT,
                                                 1.8 V, 100 C, the only file at
                                                 the slow corner's temperature;
                                                 0.339 ns in the 1 kbyte
                                                 32x256 macro's at 25 C)
``mem0_*`` and          6 ns         +0.052 ns   minus the SRAM macros' hold
``mem1_*`` enables,                              requirement, -0.052 ns
addresses and write                              (``sram_1rw1r_32_256_8``; given at
data                                             the typical point only, 1.8 V and
                                                 25 C)
every other output      6 ns         -0.901 ns   minus the largest hold requirement
                                                 of sky130hd's rising-edge
                                                 flip-flops (``dfstp_2``, slow
                                                 corner; 0.039 ns at the fast
                                                 corner)
======================  ===========  ==========  ==================================

With the read data at 17.834 ns, 2.166 ns of the period are left, less
0.5 ns of setup uncertainty: in both paths the read data goes through the
bank multiplexer straight into a register (stage C's raw word, the
readout's Y raw word) and is decoded in the next cycle. The flow repairs
hold to a margin of 0.1 ns (``HOLD_SLACK_MARGIN``), which covers the change
from the estimated parasitics of the repair to the routed ones.

One ``make pnr-spec_hist`` run at the default parameters:

================================  ============================================
figure                            value
================================  ============================================
``flow/pnr_check.py``             PASS
routed nets                       5,776, none unrouted
router DRC violations             0
setup slack, slow / fast          +1.669 ns / +1.809 ns
hold slack, slow / fast           +0.847 ns / +0.114 ns
cells (without fill cells)        7,771, of them 2,044 tap cells and 296 delay
                                  cells
flops                             1,025 (690 with reset, 335 without)
worst setup path, slow and fast   ``mem1_rd_data[26]`` ->
                                  ``u_readout.raw_word_y[26]$_DFF_P_/D``
worst read-data setup path, slow  the same path
and fast
worst read-data hold path,        ``mem0_rd_data[18]`` ->
slow / fast                       ``u_readout.raw_word_y[18]$_DFF_P_/D``,
                                  +9.681 ns / +9.961 ns
================================  ============================================

The worst path of the block at both corners is the bin RAMs' read data
into the readout's raw word: at the slow corner it arrives at 18.78 ns
(17.834 ns at the port, then an input buffer and the bank multiplexer)
against 20.45 ns required (the clock tree's 1.22 ns latency at the flop,
less 0.5 ns of uncertainty and 0.27 ns of setup). The accumulation path's
raw word has more slack; the worst path between registers runs from it
through stage C's decoder into a period counter (+7.04 ns at the slow
corner). ``flow/pnr_check.py`` prints the read-data paths
(``NS_WATCHED_INPUTS`` in ``flow/spec_hist/config.mk``) beside the worst
one. The routed netlist passes ``make gate-spec_hist`` (from X through
reset, and the top-level test against the model).

=================================================
hk_uart: UART housekeeping-telemetry framer
=================================================

.. contents::
   :local:
   :depth: 1

Overview
========

hk_uart is the instrument's housekeeping link to the spacecraft. On a
start (a trigger strobe, or a period counter) it samples ``NUM_HK``
housekeeping words, the ``NUM_PULSE`` pulse counters and the overrun
counter in one clock cycle, and sends them as one frame over an
asynchronous serial line: sync bytes, a frame counter, a length byte, the
words big-endian and a CRC-16/CCITT-FALSE. Every pulse is counted in
exactly one frame; the bit timing comes from a fractional divisor, so that
any rate between 763 baud and 25 Mbaud at 50 MHz is met within one clock
cycle at every bit edge of the frame.

::

            trigger   period
               |         |
          +----v---------v----+  start_all_go_c   +---------------+
          |     hk_start      |------------------>|  hk_snapshot  |<-- hk_in
          |  period counter   |---+               | NUM_HK words  |
          |  (TMR), overrun   |   |               +-------+-------+
          |  counter, sample  |   |  +------------+       | snap_fr_words_q
          +---------^---------+   +->|hk_pulse_cnt|<------+------------ pulse_in
                    |             |  | counters,  |       |
                    |             |  | samples    |       |
       busy         |             |  +-----+------+       |
     <----------+---+             |        | cnt_fr_words_q
                |  start_fr_ovr_q |        |              |
          +-----+-----------------v--------v--------------v---+
          |                      hk_framer                    |
          |  mode, byte index (TMR), frame counter (TMR),     |--> tmr_err
          |  byte mux, CRC enables                            |
          +---+--------------------+-----------^--------^-----+
              | fr_all_byte_c      |           |        | crc_fr_value_q
              | fr_tx_load_c       |           |   +----+------+
              |        fr_crc_*    +---------------> hk_crc16  |
              |                                |   | one byte  |
              |                tx_fr_char_end_q|   | per cycle |
          +---v--------------------------------+-+ +-----------+
          |           hk_uart_tx                 |
          |  shift register, bit step (TMR)      |-----------------> uart_tx
          +-------------------^------------------+
                              | baud_tx_bit_end_q
          +-------------------+------------------+
 baud_div |            hk_baud                   |
 -------->|  divisor, bit counter, fraction (TMR)|
          +--------------------------------------+

One clock, ``clk`` (50 MHz). One reset, ``rst_n``, active low, asserted
asynchronously; its deassertion must be synchronous to ``clk`` and comes
from the system's reset controller, as for nibble_scrub. Every input must
be synchronous to ``clk``; the block holds no synchronizer. The line
``uart_tx`` comes straight from a voted flop and never glitches.

Reference: the CRC is CRC-16/CCITT-FALSE (polynomial ``0x1021``, initial
value ``0xFFFF``, no reflection, no final XOR), the one Python's
``binascii.crc_hqx(data, 0xFFFF)`` computes. TMR as in "A Portable,
Compact, and Fault-Tolerant Processor for Spaceflight Applications",
section 4.1.

Parameters
==========

==============  =======  ==========================================================
name            default  rule
==============  =======  ==========================================================
``NUM_HK``      8        housekeeping inputs, 1 to 32
``NUM_PULSE``   8        pulse inputs, 1 to 32
``CNT_W``       16       pulse counter width, 1 to 16; sent zero-extended to 16 bits
``PERIOD_W``    32       width of the ``period`` input, 1 to 32
``PARITY``      0        0 none, 1 even, 2 odd (``hk_pkg::PARITY_NONE``, ``_EVEN``,
                         ``_ODD``)
``STOP_BITS``   1        1 or 2
``TMR_CTRL``    1        1: control state in three replicas with voters; 0: one copy
==============  =======  ==========================================================

An illegal parameter set stops elaboration with a message. Derived
figures (``hk_pkg`` functions):

=================  =================================  ===========================
name               value                              at the defaults
=================  =================================  ===========================
``NUM_WORDS``      ``NUM_HK + NUM_PULSE + 1``         17
``FRAME_LEN``      ``2 * NUM_WORDS`` (length byte)    34
``NUM_BYTES``      ``FRAME_LEN + 7`` (bytes a frame)  41
``LAST_BYTE``      ``NUM_BYTES - 1``                  40
``CHAR_BITS``      ``1 + 8 + (PARITY != 0) +          10
                   STOP_BITS``
``FRAME_BITS``     ``NUM_BYTES * CHAR_BITS``          410
``BYTE_IDX_W``     ``clog2(NUM_BYTES)``               6
``SHIFT_W``        ``1 + 8 + (PARITY != 0)``          9
=================  =================================  ===========================

Ports
=====

===============  =====  =======================  ==============================================
port             dir    width                    meaning
===============  =====  =======================  ==============================================
``clk``          in     1                        the one clock
``rst_n``        in     1                        asynchronous assert, synchronous release
``hk_in``        in     NUM_HK x 16              housekeeping words, word n in bits
                                                 ``16*n+15 : 16*n``; sampled in the start cycle
``pulse_in``     in     NUM_PULSE                event pulses; every cycle a bit is high counts
                                                 one in its counter
``trigger``      in     1                        start request; every cycle it is high is one
                                                 request
``period``       in     PERIOD_W                 start period in cycles; 0 = no periodic start
``baud_div``     in     20                       clock cycles per bit in sixteenths: integer
                                                 part ``[19:4]``, fraction ``[3:0]``; latched at
                                                 each frame start
``uart_tx``      out    1                        the serial line, idle high; reset value 1
``busy``         out    1                        a frame is being sent; reset value 0
``tmr_err``      out    1                        the replicas of a TMR register disagreed in the
                                                 last cycle; reset value 0
===============  =====  =======================  ==============================================

``uart_tx`` comes from a voted flop, ``tmr_err`` from a flop, ``busy``
from the framer's voted state through a compare. No path runs from an
input to an output.

Frame
=====

One frame is ``NUM_BYTES`` bytes, byte 0 first on the line:

==============================  ===============================  =========================
byte index                      content                          constant
==============================  ===============================  =========================
0                               ``0xEB``                         ``BYTE_SYNC_HI``
1                               ``0x90``                         ``BYTE_SYNC_LO``
2                               frame counter ``[15:8]``         ``BYTE_FCNT_HI``
3                               frame counter ``[7:0]``          ``BYTE_FCNT_LO``
4                               ``FRAME_LEN``                    ``BYTE_LEN``
``5 + 2*w``                     word w ``[15:8]``                ``BYTE_WORDS``
``6 + 2*w``                     word w ``[7:0]``
``LAST_BYTE - 1``               CRC ``[15:8]``
``LAST_BYTE``                   CRC ``[7:0]``
==============================  ===============================  =========================

Word w, for w = 0 to ``NUM_WORDS - 1``, in this order:

=================================  ===============================================
w                                  word
=================================  ===============================================
0 to ``NUM_HK - 1``                ``hk_in[w]`` as sampled in the start cycle
``NUM_HK`` to                      pulse count of ``pulse_in[w - NUM_HK]``, zero-
``NUM_HK + NUM_PULSE - 1``         extended from ``CNT_W`` bits
``NUM_HK + NUM_PULSE``             overrun count
=================================  ===============================================

The CRC covers bytes 2 to ``LAST_BYTE - 2`` (frame counter, length byte
and words), register initialised to ``0xFFFF`` at the start, MSB first,
polynomial ``0x1021``: ``crc = binascii.crc_hqx(bytes[2:-2], 0xFFFF)``.

Frame counter: the number of frames completed since reset, modulo
``2**16``. The first frame after reset carries 0. It steps at the end of
each completed frame (the last cycle of the CRC low byte's last stop bit),
so it is constant while a frame is sent. A frame cut short by reset or by
an illegal framer state (section Safe states) does not step it.

At the defaults a frame is 41 bytes: ``EB 90``, two counter bytes, ``22``
(34), 16 bytes of housekeeping, 16 of pulse counts, 2 of overrun count and
the CRC.

Character
=========

Each byte is one character of ``CHAR_BITS`` bits, in this order:

==========================  =============================  ==================
step (bit index)            line                           constant
==========================  =============================  ==================
0                           0, the start bit               ``BIT_START``
1 to 8                      data bit 0 (LSB) to bit 7      ``BIT_DATA_FIRST``
                                                           to ``BIT_DATA_LAST``
9, with parity              even: XOR of the data bits;    ``BIT_PARITY``
                            odd: its inverse
next 1 or 2                 1, stop bits
==========================  =============================  ==================

Characters follow each other with no gap: the start bit of byte k+1
begins right after the last stop bit of byte k. The line is 1 between
frames.

Bit timing
==========

``baud_div`` = D is the bit length in sixteenths of a cycle: the integer
part ``D[19:4]`` = I, the fraction ``D[3:0]`` = F. The block latches D in
the start cycle; a change of ``baud_div`` during a frame takes effect at
the next frame. A latched D below ``MIN_BAUD_DIV`` = 32 (two cycles per
bit) is replaced by 32.

Counting the frame's bits from n = 0 (the first start bit) and its first
start-bit cycle as T0 = S + 1 (S the start cycle), bit n occupies the
cycles

::

   T0 + floor(n * D / 16)  to  T0 + floor((n + 1) * D / 16) - 1

so every bit is I or I + 1 cycles long (I + 1 only when F is not zero):
**the worst bit-length jitter is one clock cycle**, and no bit edge is ever
more than one cycle early against the ideal edge ``T0 + n*D/16``; the
error does not add up over the frame. The frame's last cycle is
``E - 1`` with

::

   E = S + 1 + floor(FRAME_BITS * D / 16)

Hardware: a bit counter holds the cycles left in the current bit; at each
bit end the next bit's length is I + c, where c is the carry out of the
4-bit fraction accumulator after adding F. The accumulator is 0 at the
start, so the first bit is I cycles (the carry of 0 + F is 0).

Divisors at 50 MHz (D = round(16 * 50e6 / baud)):

========  =========  ======================  ==========  ==============
baud      D          cycles per bit          bit length  rate error
========  =========  ======================  ==========  ==============
9,600     83,333     5,208.3125              5208/5209   +0.0004 %
57,600    13,889     868.0625                868/869     -0.0008 %
115,200   6,944      434.0                   434         +0.0064 %
230,400   3,472      217.0                   217         +0.0064 %
========  =========  ======================  ==========  ==============

The rate error is that of D/16 against ``50e6 / baud``; it holds over the
whole frame within one cycle, far inside the 0.5 % target. The slowest
rate is 65535.9375 cycles per bit (763 baud), the fastest two cycles per
bit. At 115,200 baud and the defaults a frame takes
``floor(410 * 6944 / 16)`` = 177,940 cycles (3.56 ms) plus the start cycle.

Start and overrun
=================

A **start request** is a cycle in which ``trigger`` is high or the period
counter ticks, or both (both in one cycle are one request). A request in a
cycle with ``busy`` low is accepted: that cycle is the **start cycle** S.
A request in a cycle with ``busy`` high is dropped and adds one to the
overrun counter (16 bits, saturating at ``0xFFFF``).

Period counter (``PERIOD_W`` bits, reset 0), with P the ``period`` input
of the current cycle:

==========================================  =================  ==============
condition (cycle c)                         tick in cycle c    counter next
==========================================  =================  ==============
P = 0                                       no                 0
P != 0 and counter >= P - 1                 yes                0
P != 0 and counter < P - 1                  no                 counter + 1
==========================================  =================  ==============

So with a constant P the counter ticks in cycles P-1, 2P-1, 3P-1, ...
after reset (cycle 0 the first with ``rst_n`` high), whether a frame is
being sent or not. A new P takes effect at once; a P at or below the
current count plus one ticks in that cycle. With
``P >= floor(FRAME_BITS*D/16) + 1`` and no trigger, no periodic start is
ever an overrun.

What the start cycle S samples (all registers load at the end of S):

* ``hk_in``: every word as it is in S.
* Each pulse counter: the sample takes the counter's value in S (pulses of
  cycles before S); the counter restarts at ``pulse_in`` of cycle S (1 or
  0). A pulse in S is counted once, in the next frame.
* The overrun counter: the sample takes its value in S; it restarts at 0
  (the request of cycle S is the accepted one, no overrun).
* D from ``baud_div`` in S; the frame counter is not sampled, it is
  constant during the frame.

Pulse counter i (``CNT_W`` bits, reset 0) in a cycle other than a start
cycle: plus 1 if ``pulse_in[i]`` is high and it is below
``2**CNT_W - 1``; it stays at ``2**CNT_W - 1`` once there. Between
saturations, the pulses since reset equal the sum of the counts sampled so
far plus the counter.

Timing
======

Frame start, trigger in cycle S, D = 40 (2.5 cycles per bit, bits of 2
and 3 cycles), byte 0 = ``0xEB`` = ``1110_1011``, LSB first
``1,1,0,1,0,1,1,1``::

   cycle      S-1 S   +1  +2  +3  +4  +5  +6  +7  +8  +9  +10 +11
   trigger    ___/~~~\____________________________________________
   busy       _______/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
   uart_tx    ~~~~~~~\_______/~~~~~~~~~~~~~~~~~~~\___________/~~~~
   bit        idle   |start  |d0=1       |d1=1   |d2=0       |d3
   hk_in          <S >     (every word sampled at the end of S)
   pulse_in       /~~\     (a pulse in S: counted in the next frame)

Frame end and a back-to-back start: the last stop bit of the CRC low byte
ends in cycle E-1; ``busy`` falls in E; a request in E is accepted (E is
the next S), and the next start bit begins in E+1. A request in E-1 is an
overrun::

   cycle      E-2 E-1 E   E+1 E+2
   busy       ~~~~~~~\___/~~~~~~~~
   trigger    ___/~~~~~~~\________
   uart_tx    ~~~~~~~~~~~\________     (stop bit, idle, next start bit)
   overrun        +1                  (the request in E-1; E's is accepted)

Reset: ``rst_n`` low sets ``uart_tx`` high and ``busy`` low at once
(asynchronously) and holds them so; a frame in progress is abandoned with
no partial character after reset. After release the block is idle with
every counter at 0 and the frame counter at 0::

   rst_n      ~~~~~~\_______/~~~~~~~~
   uart_tx    ~\___/~~~~~~~~~~~~~~~~~     (mid-character at reset: high at once)
   busy       ~~~~~~\________________

Cycle-by-cycle outputs, for a model: with S the start cycle and E as
above, ``busy`` is high exactly in cycles S+1 to E-1; ``uart_tx`` is the
value of bit n (section Bit timing) in those cycles and 1 in every other
cycle; ``tmr_err`` is high in cycle c+1 exactly when the replicas of some
TMR register disagree in cycle c (cycles with ``rst_n`` low count not;
``tmr_err`` is 0 in reset).

Framer states
=============

The framer's state is ``fr_state_t`` (a struct of hk_framer): ``mode``
(``fr_mode_e``, 2 bits) and ``byte_idx`` (``BYTE_IDX_W`` bits, just enough
for ``LAST_BYTE``, so that every bit toggles in operation), the index of
the byte in the transmitter. The
transmitter's step is ``bit_idx`` (4 bits), the character bit on the line.

=============  ==========================  =====================================
state          encoding                    meaning
=============  ==========================  =====================================
IDLE           mode ``FR_IDLE`` = 2'b00,   no frame; ``busy`` low
               any ``byte_idx``
SEND(k)        mode ``FR_SEND`` = 2'b11,   byte k of the frame in the transmitter;
               ``byte_idx`` = k <=         ``busy`` high
               ``LAST_BYTE``
illegal        mode 2'b01 or 2'b10, or     ``busy`` low; left at the next edge
               ``FR_SEND`` with k >
               ``LAST_BYTE``
=============  ==========================  =====================================

::

                 start request
        +------+ (busy low)       +---------+  char end, k < LAST_BYTE
        | IDLE |----------------->| SEND(0) |------> SEND(1) ... SEND(LAST_BYTE)
        +------+                  +---------+                        |
          ^  ^                                                       |
          |  +------------- char end, k = LAST_BYTE -----------------+
          |                 (frame counter + 1)
          +--- illegal (next edge; a start request in that cycle goes to SEND(0))

Transition table (conditions in cycle c, state at the edge ending c):

=============  ================================  ==============  =========================
state          condition                         next state      also at that edge
=============  ================================  ==============  =========================
IDLE           start request                     SEND(0)         sample, latch D, load
                                                                 byte 0, CRC to ``0xFFFF``
IDLE           none                              IDLE, k = 0     transmitter all ones
SEND(k)        char end, k < ``LAST_BYTE``       SEND(k+1)       load byte k+1; CRC over
                                                                 it if 2 <= k+1 <=
                                                                 ``LAST_BYTE - 2``
SEND(k)        char end, k = ``LAST_BYTE``       IDLE, k = 0     frame counter + 1
SEND(k)        no char end                       SEND(k)         start request: overrun
illegal        start request                     SEND(0)         as from IDLE
illegal        none                              IDLE, k = 0     transmitter all ones
=============  ================================  ==============  =========================

*Char end* is the last cycle of the last stop bit of a character: a bit
end (the bit counter at 0 while ``busy`` is high) with ``bit_idx`` at
``CHAR_BITS - 1``, or above it.

Transmitter steps (``bit_idx``), at the edge ending cycle c:

=========================================  ================================================
condition in cycle c                       shift register and ``bit_idx`` next
=========================================  ================================================
load (start cycle or char end with more    the character of the new byte, LSB (start bit)
bytes)                                     in bit 0; ``bit_idx`` 0
``busy`` low and no load                   all ones; ``bit_idx`` 0
bit end, ``bit_idx`` < ``CHAR_BITS - 1``   shifted right by one, 1 in at the top;
                                           ``bit_idx`` + 1
bit end, ``bit_idx`` >= ``CHAR_BITS - 1``  shifted right, 1 in; ``bit_idx`` 0 (the frame's
(char end), no load                        end)
otherwise                                  unchanged
=========================================  ================================================

The shift register holds the start, data and parity bits (``SHIFT_W``
bits); ``uart_tx`` is its bit 0. A character loads as ``{parity, data,
0}``; the ones shifted in behind them are the stop bits and the idle
line.

Bit counter (``bit_left``, 16 bits) and fraction (``frac_acc``, 4 bits),
at the edge ending cycle c, with the latched D = {I, F}:

=========================  ==========================================================
condition in cycle c       next
=========================  ==========================================================
start cycle                D latched (``max(baud_div, 32)``); ``bit_left`` = I - 1;
                           ``frac_acc`` = F
``busy``, ``bit_left`` 0   {c, ``frac_acc``} = ``frac_acc`` + F; ``bit_left`` =
(bit end)                  I - 1 + c
``busy``, ``bit_left`` >0  ``bit_left`` - 1
otherwise                  unchanged
=========================  ==========================================================

Safe states
===========

Only multiple upsets, or one upset with ``TMR_CTRL`` = 0, reach an illegal
encoding.

* Framer: an illegal state in cycle c sets ``busy`` low in c; the
  transmitter loads all ones at the end of c, so ``uart_tx`` is high from
  c+1, and the framer is IDLE from c+1 (or starts a new frame if c holds a
  start request). The frame counter does not step.
* Transmitter: ``bit_idx`` from ``CHAR_BITS`` to 15 ends the character at
  the end of the current bit, as the last stop bit would; the frame goes
  on with the next byte, and the receiver sees a framing or CRC error.
* Bit counter, fraction, divisor and period counter have no illegal
  encoding: every value is a legal, if wrong, count.

Triple modular redundancy
=========================

With ``TMR_CTRL`` = 1 every control register is an ``ns_tmr_reg`` (the
project's shared primitive, with ``ns_majority`` and ``ns_tmr_pkg``):
three replicas, one voter per replica, and voter refresh (each replica
loads from its own voter when it is not written), so an upset lives for
one cycle. The next state is computed from voter 0 and written to all
three replicas. With ``TMR_CTRL`` = 0 each is one plain register.

==========================  ===========  ============================  =============================
register                    unit         bits per replica              instance
==========================  ===========  ============================  =============================
period counter              hk_start     ``PERIOD_W``                  ``u_start.u_period_tmr``
framer state                hk_framer    ``2 + BYTE_IDX_W``            ``u_framer.u_state_tmr``
frame counter               hk_framer    16                            ``u_framer.u_fcnt_tmr``
bit clock                   hk_baud      40 (``baud_state_t``: div     ``u_baud.u_baud_tmr``
                                         20, bit_left 16, frac_acc 4)
transmitter                 hk_uart_tx   ``SHIFT_W + 4`` (shift        ``u_tx.u_tx_tmr``
                                         register, ``bit_idx``)
==========================  ===========  ============================  =============================

Inside ``ns_tmr_reg`` the replicas are ``replica_q[NUM_REP-1:0][WIDTH-1:0]``,
writable from the simulator; replica i is bits ``i*WIDTH +: WIDTH``, and the
struct's fields in declaration order from the top bit: ``fr_state_t`` is
``{mode [1:0], byte_idx}`` (8 bits at the defaults), ``baud_state_t``
``{div [19:0], bit_left [15:0], frac_acc [3:0]}``, the transmitter's
``{shift [SHIFT_W-1:0], bit_idx [3:0]}`` (13 bits at the defaults).

A single upset in one replica, in any cycle, leaves ``uart_tx`` and
``busy`` cycle for cycle unchanged; only ``tmr_err`` shows it, one cycle
later. Two replicas of one bit upset in the same cycle change the voted
value, and voter refresh keeps it.

Unprotected registers, and what one upset in one of them does:

==============================  ==================================================
register                        effect of one upset
==============================  ==================================================
snapshot word (hk_snapshot)     before its byte is loaded: the frame carries the
                                flipped bit, the CRC covers it (not detected);
                                after: none. The next start overwrites it.
pulse counter (hk_pulse_cnt)    the count of that interval is off by
                                ``2**b`` (bit b) or leaves saturation; sent in the
                                next frame, then cleared
pulse sample (hk_pulse_cnt)     as a snapshot word
overrun counter (hk_start)      as a pulse counter
overrun sample (hk_start)       as a snapshot word
CRC register (hk_crc16)         during a frame: the CRC sent is wrong and the
                                ground discards that frame; between frames: none
``tmr_err`` flop                ``tmr_err`` wrong for one cycle
==============================  ==================================================

With ``TMR_CTRL`` = 0, one upset of a control register: framer mode, see
Safe states; ``byte_idx``: bytes skipped or repeated (CRC error) or the
frame abandoned; frame counter: the count jumps; divisor: the rate of the
rest of the frame changes; ``bit_left``: one bit lengthened (up to 65536
cycles) or shortened; ``frac_acc``: one bit one cycle off; shift register:
one bit on the line flipped; ``bit_idx``: one character shortened or
lengthened; period counter: the next periodic start earlier or later.

Units and interfaces
====================

Each unit is one module in ``rtl/hk_uart/``; the file list is
``rtl/hk_uart/hk_uart.f``, which also names the shared TMR primitives in
``rtl/common/``. Signals between units are named
``source_destination_meaning_stage``: units ``start``, ``snap``
(hk_snapshot), ``cnt`` (hk_pulse_cnt), ``fr`` (hk_framer), ``crc``,
``baud``, ``tx``, or ``all`` for several; stages ``q`` (a function of
flops only) and ``c`` (combinational from this cycle's inputs).

==============  ================================================================
unit            function
==============  ================================================================
hk_pkg          widths, limits, frame layout, character steps, framer modes,
                the bit clock's state struct
hk_start        period counter (TMR), start request and accept, overrun counter
                and its sample
hk_snapshot     ``NUM_HK`` sample registers
hk_pulse_cnt    ``NUM_PULSE`` saturating counters and their samples
hk_framer       framer state and frame counter (TMR), byte mux, transmitter load,
                CRC enables, ``tmr_err``
hk_crc16        CRC register, one byte per cycle
hk_baud         latched divisor, bit counter, fraction accumulator (TMR), bit end
hk_uart_tx      shift register and bit step (TMR), parity, ``uart_tx``, char end
hk_uart         top, wiring and parameter checks only
==============  ================================================================

Inter-unit signals at the top:

==========================  =======================  ===========================================
signal                      width                    meaning
==========================  =======================  ===========================================
``start_all_go_c``          1                        start cycle: a request with ``busy`` low
``start_fr_ovr_q``          16                       overrun count sampled at the last start
``snap_fr_words_q``         NUM_HK x 16              housekeeping words sampled at the last start
``cnt_fr_words_q``          NUM_PULSE x 16           pulse counts sampled at the last start
``fr_all_active_q``         1                        framer in SEND(k) (also ``busy``)
``fr_tx_load_c``            1                        load ``fr_all_byte_c`` into the transmitter
``fr_all_byte_c``           8                        byte to load (and to the CRC)
``fr_crc_init_c``           1                        CRC register to ``0xFFFF`` (start cycle)
``fr_crc_en_c``             1                        CRC over ``fr_all_byte_c``
``crc_fr_value_q``          16                       CRC register
``baud_tx_bit_end_q``       1                        last cycle of a bit (``busy`` and bit
                                                     counter 0)
``tx_fr_char_end_q``        1                        char end (bit end at the last step)
``start_fr_mismatch_q``,    1 each                   replicas of that unit's TMR register(s)
``baud_fr_mismatch_q``,                              disagree
``tx_fr_mismatch_q``
==========================  =======================  ===========================================

Unit port lists
---------------

::

   hk_start #(PERIOD_W, TMR_CTRL)
     in  clk, rst_n
     in  trigger, [PERIOD_W-1:0] period
     in  fr_all_active_q
     out start_all_go_c
     out word_t start_fr_ovr_q
     out start_fr_mismatch_q

   hk_snapshot #(NUM_HK)
     in  clk, rst_n
     in  word_t [NUM_HK-1:0] hk_in
     in  start_all_go_c
     out word_t [NUM_HK-1:0] snap_fr_words_q

   hk_pulse_cnt #(NUM_PULSE, CNT_W)
     in  clk, rst_n
     in  [NUM_PULSE-1:0] pulse_in
     in  start_all_go_c
     out word_t [NUM_PULSE-1:0] cnt_fr_words_q

   hk_framer #(NUM_HK, NUM_PULSE, TMR_CTRL)
     in  clk, rst_n
     in  start_all_go_c
     in  word_t [NUM_HK-1:0] snap_fr_words_q
     in  word_t [NUM_PULSE-1:0] cnt_fr_words_q
     in  word_t start_fr_ovr_q
     in  [15:0] crc_fr_value_q
     in  tx_fr_char_end_q
     in  start_fr_mismatch_q, baud_fr_mismatch_q, tx_fr_mismatch_q
     out fr_all_active_q
     out fr_tx_load_c, byte_t fr_all_byte_c
     out fr_crc_init_c, fr_crc_en_c
     out tmr_err

   hk_crc16
     in  clk, rst_n
     in  fr_crc_init_c, fr_crc_en_c, byte_t fr_all_byte_c
     out [15:0] crc_fr_value_q

   hk_baud #(TMR_CTRL)
     in  clk, rst_n
     in  [19:0] baud_div
     in  start_all_go_c, fr_all_active_q
     out baud_tx_bit_end_q
     out baud_fr_mismatch_q

   hk_uart_tx #(PARITY, STOP_BITS, TMR_CTRL)
     in  clk, rst_n
     in  fr_all_active_q
     in  fr_tx_load_c, byte_t fr_all_byte_c
     in  baud_tx_bit_end_q
     out uart_tx
     out tx_fr_char_end_q
     out tx_fr_mismatch_q

Instance names at the top: ``u_start``, ``u_snapshot``, ``u_pulse_cnt``,
``u_framer``, ``u_crc``, ``u_baud``, ``u_tx``. Data registers: the
snapshot ``u_snapshot.snap_q``, the counters ``u_pulse_cnt.count_q`` and
samples ``u_pulse_cnt.sample_q``, the overrun counter
``u_start.ovr_count_q`` and sample ``u_start.ovr_sample_q``, the CRC
``u_crc.crc_q``.

Reset values: period counter 0; framer IDLE with ``byte_idx`` 0; frame
counter 0; bit clock all zero; shift register all ones with ``bit_idx`` 0;
snapshot, counters, samples and overrun 0; CRC ``0xFFFF``; ``tmr_err`` 0.

Assertions
==========

Bound checker modules (``rtl/hk_uart/chk/``, file list ``chk.f``) hold the
concurrent assertions; every simulation binds them with assertions on.
They must hold in every test, from reset on:

* The line is high whenever no frame is being sent: ``uart_tx`` is 1 in
  every cycle in which ``busy`` is low and was low in the cycle before; it
  is 1 in reset.
* ``busy`` rises only in the cycle after a start cycle and is high in
  every such cycle; without an illegal framer state it falls only in the
  cycle after a char end of byte ``LAST_BYTE``.
* A start bit is followed by exactly ``CHAR_BITS - 1`` more bits: between
  two transmitter loads of one frame, and from the last load to the end of
  the frame, exactly ``CHAR_BITS`` bit ends.
* Every bit lasts I or I + 1 cycles of the D latched at its frame's start
  (I only when F is 0).
* ``busy`` stays high for exactly ``floor(FRAME_BITS*D/16)`` cycles.
* Pulses are counted once: for each pulse input, the pulses since reset
  equal the sum of the counts sampled plus the counter, while it has never
  saturated (with a reduced ``CNT_W`` the formal proof uses).
* Each start request with ``busy`` high adds exactly one to the overrun
  counter (below saturation); a start cycle clears it.
* The frame counter steps by one at each frame end and never elsewhere.
* With ``TMR_CTRL`` = 1, ``tmr_err`` is high one cycle after a disagreement
  and at no other time; with ``TMR_CTRL`` = 0 it is always 0.
* No framer state is illegal in operation without upsets.

Formal proofs
=============

``make formal-hk_uart`` runs SymbiYosys in prove mode on two harnesses in
``tests/hk_uart/formal/``, every task within a 120 s limit. The only
assumption is a reset in the first cycle; every other input is free.

=====================  ==============================================  ==============================
task                   proves                                          concurrent assertion
=====================  ==============================================  ==============================
``hk_block``           the line idle high outside a frame; no pulse    ``hk_top_chk``:
full_tmr1 (defaults),  lost or counted twice (the counter plus the     ``a_line_idle_high``;
small_tmr1,            samples equal the pulses since reset); the      ``hk_pulse_chk``:
small_tmr0 (one word,  sample taken in the start cycle                 ``a_pulse_counted_once``,
two pulses, a 2-bit                                                    ``a_sample_of_start``,
counter, a 4-bit                                                       ``a_sample_held``
period)
``hk_tmr`` plain,      a clean instance and one with any single        ``hk_framer_chk``:
parity (reduced size)  replica bit inverted in any cycle drive the     ``a_tmr_err_next``
                       same ``uart_tx`` and ``busy``, and ``tmr_err``  (the unchanged line is
                       rises one cycle after the upset; the script     compared with the model
                       fails unless it inserted one inverter per       by the upset tests)
                       replica bit (237, 240)
=====================  ==============================================  ==============================

Test plan and cover points
==========================

The receiver model, frame model, cycle model and benches in
``tests/hk_uart/`` are written from this document by someone other than the
designer. The receiver samples at the nominal bit centre from the start
bit's falling edge and checks start, parity and stop bits; the CRC is
checked with ``binascii.crc_hqx``; every output is compared with the cycle
model in every cycle, at 14 builds (the defaults, the reduced set, the other
parity and stop-bit builds, the largest frame and a one-word frame for the
slow rates). Cover points are in the bound checkers; ``make
coverage-hk_uart`` fails unless each is hit.

==============================  ==============================================================
feature                         cover points
==============================  ==============================================================
frame layout and CRC            ``c_frame_done``, ``c_char_zero``, ``c_char_ones``
parity and stop-bit builds      ``c_parity_one``, ``c_parity_zero``
bit timing at 9,600 to          ``c_div_9600``, ``c_div_57600``, ``c_div_115200``, ``c_div_230400``,
230,400 baud, fractions, the    ``c_div_fraction``, ``c_div_below_min``, ``c_long_bit``,
slowest divisor                 ``c_short_bit_with_fraction``, ``c_longest_bit``
divisor changed mid-frame       ``c_div_change_in_frame``
starts                          ``c_start_trigger``, ``c_start_period``,
                                ``c_start_trigger_and_period``, ``c_period_shrunk``
overruns, back-to-back frames   ``c_overrun_trigger``, ``c_overrun_period``,
                                ``c_overrun_saturated``, ``c_back_to_back``
pulses                          ``c_pulse_in_start``, ``c_pulse_on_saturated``,
                                ``c_saturated_sampled``
frame counter                   ``c_fcnt_wrap``
reset in a frame                ``c_reset_in_frame``
single-replica upsets           ``c_upset_state``, ``c_upset_fcnt``, ``c_upset_period``,
                                ``c_upset_baud``, ``c_upset_tx``
==============================  ==============================================================

Without a cover point: two replicas upset in one cycle, every control bit
without TMR, the unprotected registers, random state without reset, and
random traffic on three seeds. Twelve upsets without TMR must stop the run
at the assertion each breaks.

Implementation
==============

sky130hd, one clock at 50 MHz (20 ns period), slow (ss, 100 C, 1.60 V)
and fast (ff, -40 C, 1.95 V) corners, ``sky130_fd_sc_hd__buf_4`` driving
every input and 15 fF on every output (``flow/hk_uart/``). Every port but
``clk`` has a maximum delay for setup and a minimum delay for hold:

======================  ===========  ==========  ==================================
ports                   setup (max)  hold (min)  reason of the minimum
======================  ===========  ==========  ==================================
every input, ``rst_n``  6 ns         0 ns        the drivers' minimum
included                                         clock-to-output, not known
                                                 (neighbours not named)
every output            6 ns         -0.901 ns   minus the largest hold requirement
                                                 of sky130hd's rising-edge
                                                 flip-flops (``dfstp_2``, slow
                                                 corner; 0.039 ns at the fast
                                                 corner)
======================  ===========  ==========  ==================================

The flow repairs hold to a margin of 0.1 ns (``HOLD_SLACK_MARGIN``), which
covers the change from the estimated parasitics of the repair to the routed
ones.

``make elab-hk_uart`` at both parameter sets: no latch, loop, undriven or
multiply driven net; the five TMR registers keep every bit in all three
replicas with three voters each at the defaults (13, 40, 16, 8 and 32 bits
per replica), one copy each in the second set.

One layout run at the defaults, ``make pnr-hk_uart``:

================================  ============================================
figure                            value
================================  ============================================
``flow/pnr_check.py``             PASS
routed nets                       5,030, none unrouted
router DRC violations             0
setup slack, slow / fast          +1.926 ns / +9.964 ns
hold slack, slow / fast           +0.683 ns / +0.066 ns
cells (without fill cells)        6,398, of them 1,536 tap cells and 491 delay
                                  cells
flops                             760 (717 with reset, 43 with set)
worst setup path (slow and fast)  ``period[2]`` ->
                                  ``u_snapshot.snap_fr_words_q[123]$_DFFE_PN0P_/D``
================================  ============================================

The start decision is combinational from ``trigger`` and ``period`` to
every sample register's enable, so that the sampling cycle is the
request's own; it is the longest path and meets 50 MHz with 1.9 ns to
spare at the slow corner (``period`` arriving 6 ns after the edge). The
routed netlist passes ``make gate-hk_uart`` (from X through reset, and
frames against the model).

==========================================
evt_builder: event builder
==========================================

.. contents::
   :local:
   :depth: 1

Overview
========

evt_builder takes detector hits from ``NUM_CH`` channels, stamps each with a
44-bit timestamp, orders them oldest first and packs them into 32-bit
buffer words. It is the event writer on nibble_scrub's write port: it writes
the words into a ring of ``BUF_DEPTH`` words at the bottom of the event
buffer and never writes over a word the readout has not read. A hit that
cannot be taken is lost, counted and reported in the word stream itself;
a word that entered the block's FIFO is never dropped. Control state is
held in triple modular redundancy (TMR) with the shared primitives
``ns_tmr_reg`` and ``ns_majority``.

::

   hit_strobe[c], hit_height[c]
          |
   +------v-------+  cap_arb_valid_c, cap_arb_load_c  +--------------+
   | eb_capture   |---------------------------------->| eb_age_arb   |
   | one register |                                   | age matrix,  |
   | per channel  |<--------+  pack_all_drain_p  +----| round robin, |
   | valid in TMR |         +--------------------+    | pick (TMR)   |
   +--^--------+--+                           |       +------+-------+
      |        | cap_pack_entry_c,            |              | arb_pack_grant_c
      |        | cap_pack_lost_c              |              |
   +--+------------+                     +----+--------------v---+
   | eb_timestamp  |                     | eb_packer             |
   | 44-bit count  |                     | status, epoch, hit    |
   | (TMR)         |                     | loss state (TMR)      |--> lost_count
   +---------------+                     +-----------+-----------+
     ts_cap_time_c                                   | pack_fifo_push_p, pack_fifo_word_p
                                         +-----------v-----------+
                                         | eb_fifo + eb_fifo_mem |--> fifo_hwm
                                         | pointers, high-water  |
                                         | mark (TMR)            |
                                         +-----------+-----------+
                                                     | fifo_ring_head_f, fifo_ring_count_f
                                         +-----------v-----------+
                            rd_ptr ----->| eb_ring_writer        |--> wr_req, wr_addr, wr_data
                                         | request, ring pointer |<-- wr_gnt
                                         | (TMR)                 |--> ring_wr_ptr, ring_level,
                                         +-----------------------+    tmr_err

One clock, ``clk``. One reset, ``rst_n``, active low, asserted
asynchronously; its deassertion must be synchronous to ``clk`` and is
supplied by the system's reset controller (no synchronizer inside, as in
nibble_scrub). The hit inputs must be synchronous to ``clk``.

Parameters
==========

================  ===========  ==================================================
name              default      rule
================  ===========  ==================================================
``NUM_CH``        16           2 to 16 (the channel field has four bits)
``PH_W``          12           1 to 12; the height is zero-extended to 12 bits
``FIFO_DEPTH``    32           power of two, 2 to 256
``BUF_DEPTH``     4096         2 to ``2**ADDR_W``; need not be a power of two
``ADDR_W``        12           1 to 32; equal to nibble_scrub's ``ADDR_W``
``TMR_CTRL``      1            1: triplicated control state with voters;
                               0: one copy
``TS_RESET``      0            44-bit timestamp held in reset; tests set it
                               near an epoch or counter rollover
================  ===========  ==================================================

An illegal parameter set stops elaboration with a message. Constants fixed
by the word format are in ``eb_pkg``:

====================  =====  ================================================
name                  value  meaning
====================  =====  ================================================
``TS_W``              44     timestamp width
``FINE_W``            14     fine part, timestamp bits [13:0], in hit words
``EPOCH_W``           30     epoch, timestamp bits [43:14], in epoch words
``LOST_W``            26     lost-hit count field of a status word
``LOST_TOTAL_W``      32     width of the ``lost_count`` output
``LATENCY_MIN``       3      strobe to ``wr_req`` of an isolated hit
====================  =====  ================================================

Ports
=====

All outputs come from flops. With ``TMR_CTRL`` = 1, ``wr_req``, ``wr_addr``,
``ring_wr_ptr``, ``lost_count`` and ``fifo_hwm`` come from three flops
through a majority voter; ``wr_data`` comes from the FIFO storage through
its read multiplexer.

===================  =====  =====================  ==========================================
port                 dir    width                  meaning
===================  =====  =====================  ==========================================
``clk``              in     1                      the one clock
``rst_n``            in     1                      asynchronous assert, synchronous release
``hit_strobe``       in     ``NUM_CH``             one-cycle hit strobe per channel
``hit_height``       in     ``NUM_CH`` x ``PH_W``  pulse height, valid with its strobe
``wr_req``           out    1                      write request; holds with ``wr_addr``
                                                   and ``wr_data`` until ``wr_gnt``
``wr_addr``          out    ``ADDR_W``             ring address of the word
``wr_data``          out    32                     buffer word
``wr_gnt``           in     1                      write granted; ignored without ``wr_req``
``rd_ptr``           in     ``ADDR_W``             the readout's next word to read
``ring_wr_ptr``      out    ``ADDR_W``             next ring address to be written (equal
                                                   to ``wr_addr``)
``ring_level``       out    ``ADDR_W``             unread words in the ring, one cycle late
``lost_count``       out    32                     hits lost since reset, saturating; a
                                                   loss in cycle n shows from n+2
``fifo_hwm``         out    log2(FIFO_DEPTH)+1     most words the FIFO has held since reset
``tmr_err``          out    1                      replicas disagreed in the previous cycle
===================  =====  =====================  ==========================================

``hit_height`` is a packed array: channel c's height is bits
``[c*PH_W +: PH_W]``. Connected to nibble_scrub: ``wr_req``, ``wr_addr``,
``wr_data`` and ``wr_gnt`` to the ports of the same names, ``wr_inject``
tied to zero, ``DATA_W`` = 32 and ``BUF_DEPTH`` at most ``DEPTH``, so that
``wr_addr_err`` never rises.

Word format
===========

Every buffer word carries its type in bits [31:30]. Type ``00`` is never
written, so a word of an initialized (all-zero) buffer reads as empty.

======  ======  ========  =============================================
type    name    bits      field
======  ======  ========  =============================================
``01``  hit     [29:26]   channel number
                [25:12]   fine timestamp, ``T[13:0]``
                [11:0]    pulse height, zero-extended from ``PH_W``
``10``  epoch   [29:0]    epoch, ``T[43:14]``, of the hits that follow
``11``  status  [29:26]   code ``0001``: hits were lost
                [25:0]    lost-hit count, saturating
``00``  empty   \-        never written
======  ======  ========  =============================================

Status codes other than ``0001`` are reserved and never written. The count
of a status word saturates at ``2**26 - 1``. A hit's full timestamp is the
epoch of the last epoch word before it, times ``2**14``, plus its fine
timestamp.

Timestamp
=========

A 44-bit counter that holds ``TS_RESET`` while ``rst_n`` is low and steps by
one every cycle, wrapping from ``2**44 - 1`` to 0 (4.07 days at 50 MHz; an
epoch lasts ``2**14`` cycles, 327.68 us).

**Cycle 0** begins at the first rising edge of ``clk`` at which ``rst_n`` is
sampled high, as in nibble_scrub; the counter steps at that edge, so in
cycle n it holds ``T(n) = (TS_RESET + 1 + n) mod 2**44``. A hit whose strobe
is high in cycle n (sampled at the edge that ends cycle n) has timestamp
``T(n)``. A strobe sampled at the edge that starts cycle 0 is captured with
T(-1) = ``TS_RESET``.

Per-cycle rules
===============

Everything below happens in one cycle n, from the state at its start;
results are visible in cycle n+1. Terms: ``V(n)`` the set of channels whose
capture register is full, ``count(n)`` the words in the FIFO (the one
offered on the write port included), ``wr_ptr(n)`` the ring write pointer
(``ring_wr_ptr``).

1. **Select.** The arbiter picks one channel of ``V(n)``, the oldest capture
   (see Ordering). Nothing is picked if ``V(n)`` is empty.
2. **Pack.** If a channel is picked and ``count(n) < FIFO_DEPTH``, the
   packer pushes exactly one word, the first that applies:

   a. a **status word** with the pending lost-hit count, if that count is
      not zero and no status word is open. The status word is now open, the
      epoch is no longer known, and the pending count restarts from the
      hits lost in cycle n;
   b. an **epoch word** with the picked capture's epoch, if no epoch is
      known or the known epoch differs from it. That epoch is now known;
   c. the picked capture's **hit word**. The capture register is drained
      and any open status word is closed.

   With ``count(n) = FIFO_DEPTH`` nothing is pushed, even if a word leaves
   the FIFO in the same cycle.
3. **Capture.** A channel whose strobe is high takes the hit, with ``T(n)``
   and its height, if its register is empty or is drained in this cycle.
   Otherwise the hit is **lost**: it is added to the pending count
   (saturating at ``2**26 - 1``), which rule 2 sees from cycle n+1, and to
   ``lost_count`` (saturating at ``2**32 - 1``), which shows it from cycle
   n+2. The loss is counted one cycle later than it happens so that no adder
   sits behind the hit inputs or the arbiter; the pending count as rule 2
   uses it is the sum of a register and the losses of cycle n-1.
4. **Write.** See Ring buffer.

Reset leaves no epoch known, no status word open and the pending count at
zero, so the first hit after reset is preceded by an epoch word. Between an
open status word and the hit that closes it there is always exactly its
epoch word, so every loss puts three words in the stream: status, epoch,
hit. Hits lost while a status word is open are reported by the next status
word, before the next hit after the one that closes it. A status word is
pushed only for a picked capture, so a pending count waits for the next
hit. A loss needs a full capture register, so a hit is waiting whenever
hits are lost, except when the only full register is the one whose open
sequence is being written: hits lost then are reported before the next hit
captured after it, however late that comes (``lost_count`` shows them
two cycles after the loss).

No hit word is ever out of epoch: a hit word is pushed only when the known
epoch equals its own.

Ordering
========

The capture registers are ordered by an age matrix: ``older[i][j]`` is set
when channel i's capture was taken in an earlier cycle than channel j's.
When channel j captures, ``older[i][j]`` is set for every channel i whose
register stays full, and ``older[j][i]`` is cleared; captures taken in the
same cycle are mutually unordered. A drained register clears its row and
column.

Channel i is a **candidate** when it is full and no full channel is older.
The candidates are the captures of the earliest capture cycle. Among them
the arbiter picks the first channel at or after the round-robin pointer,
counting upward and wrapping from ``NUM_CH - 1`` to 0. The pointer resets to
0 and, when a hit word of channel k is pushed, becomes ``k + 1`` (0 after
``NUM_CH - 1``); it does not move on status or epoch words, so the channel
picked for a sequence stays picked until its hit word is pushed.

The timestamps of the hit words entering the FIFO therefore never
decrease (modulo ``2**44``; the rollover is always behind an epoch word),
and captures of one cycle go out in round-robin order.

Should the matrix ever hold no candidate among full channels, which takes
upsets in two replicas, the arbiter picks among all full channels by the
same round-robin rule, so that it cannot hang.

Pick register
-------------

The rules above say which channel the packer works on in cycle n; the
arbiter makes that choice one cycle ahead and holds it in a register, so
that the packer's decision starts from flops and is not in series with the
age matrix and the round robin. The grant is the pick register's channel
while that channel is full. At the end of every cycle:

==================================  =========================================
in this cycle                       the pick register takes
==================================  =========================================
the granted channel is not drained  the same channel (it stays the oldest:
                                    captures made meanwhile are younger)
it is drained, or nothing is        the next pick: the candidate of the other
granted, and another channel is     full channels (the rest), by age, then
full                                round robin from the granted channel
                                    plus one (the pointer it is about to
                                    have), or from the pointer if nothing is
                                    granted
no other channel is full            the first of this cycle's new captures
                                    (strobes into empty registers and into
                                    the drained one) at or after that same
                                    pointer, or nothing
==================================  =========================================

This is the channel the rules pick from ``V(n+1)`` in cycle n+1: the rest
stays full and is older than every new capture, so the oldest of
``V(n+1)`` is among the rest if there is one, and the pointer of cycle n+1
is the one used. So grants, words, losses and every latency are the same,
cycle for cycle, as if the arbiter picked from ``V(n)`` in cycle n. The
pick register's next state depends on the hit strobes and on flops, and on
the drain only through the register's enable.

Ring buffer
===========

The ring is ``BUF_DEPTH`` words at buffer addresses 0 to ``BUF_DEPTH - 1``.
The unread words are those from ``rd_ptr`` up to, not including, the write
pointer, wrapping at ``BUF_DEPTH``. The block distinguishes a full ring
from an empty one by always leaving one word free: the ring holds at most
``BUF_DEPTH - 1`` unread words, and ``wr_ptr = rd_ptr`` means empty. This
needs no state shared with the readout beyond its pointer.

The FIFO's oldest word (its head) is what the write port offers: ``wr_data``
is the head word, ``wr_addr`` is ``wr_ptr``. In cycle n:

* the write is **accepted** if ``wr_req`` and ``wr_gnt`` are both high. The
  head leaves the FIFO and ``wr_ptr`` steps, wrapping from ``BUF_DEPTH - 1``
  to 0;
* ``next_ptr`` is ``wr_ptr`` after that step, and there is **space** if
  ``rd_ptr < BUF_DEPTH`` and ``next_ptr + 1`` (wrapping at ``BUF_DEPTH``)
  differs from ``rd_ptr``;
* ``wr_req`` is high in cycle n+1 if it was high and not granted in cycle
  n, or if it was low or granted, the FIFO holds a word besides the one
  accepted (``count(n) - accepted >= 1``) and there is space.

So a raised request holds, with its address and data, until its grant (the
head of the FIFO is not touched until it leaves), and it is raised only
when writing its word still leaves one word free. Free space grows only by
the readout; a ring without space stops the writer, the FIFO fills, the
packer stops, the capture registers stay full and later hits are lost.
Nothing already in the FIFO is lost and no unread word is overwritten.

The readout must move ``rd_ptr`` only forward, from its value to at most
the write pointer; a bound checker flags any other move. A pointer at or
above ``BUF_DEPTH`` counts as no space. After reset the write pointer is 0;
the readout is expected to restart at 0 as well.

``ring_level`` in cycle n+1 is ``wr_ptr(n) - rd_ptr(n)`` if that is not
negative, otherwise ``wr_ptr(n) + BUF_DEPTH - rd_ptr(n)``, kept to ``ADDR_W``
bits.

On nibble_scrub's write port the grant comes in the write slot of every
frame of ``FRAME_LEN`` cycles (4 at the defaults), so the ring is written at
one word per frame at most. The FIFO drains at that rate while the packer
fills it at up to one word per cycle.

Latency
=======

Latency is counted from the cycle of a hit's strobe to the first cycle in
which ``wr_req`` is high with that hit's word.

* **Isolated hit**, its epoch known, no other word waiting, ring with
  space: exactly ``LATENCY_MIN`` = 3 cycles (capture in n, pushed in n+1,
  in the FIFO in n+2, offered in n+3).
* With an epoch word before it: the epoch word is offered in n+3, and the
  hit word in the cycle after the epoch word's grant (at most F+3 cycles,
  F the grant period). With a status and an epoch word before it: the cycle
  after the epoch word's grant (at most 2F+3 cycles). With an epoch word,
  then a status word for a loss counted after it, then the second epoch
  word that the status word calls for: at most 3F+3 cycles.
* **Bound.** With the ring never without space and a grant at least every
  F cycles while ``wr_req`` is high, a hit that is not lost reaches
  ``wr_req`` at most ``LATENCY_MIN + F * (FIFO_DEPTH + 4 * NUM_CH - 1)``
  cycles after its strobe: ahead of its word are at most ``FIFO_DEPTH``
  words in the FIFO, at most four words (epoch, status, epoch, hit) for
  each of the other ``NUM_CH - 1`` captures, and its own three. With
  nibble_scrub's defaults (F = 4): **383 cycles** (7.66 us). ``eb_pkg``
  gives the bound as ``latency_max(frame_len, fifo_depth, num_ch)`` and the
  four words as ``WORDS_PER_CAPTURE_MAX``. A capture starts with an epoch
  word only when its epoch is not the known one, after reset or at an epoch
  change, so four-word captures are rare; the bound does not count on it.

Rate targets
============

* **Sustained:** one buffer word per nibble_scrub frame. Hits at a long-run
  rate below that, epoch words included (one per ``2**14`` cycles), are not
  lost as long as no channel strobes while its capture register is full;
  with the FIFO not full a register is drained within one cycle per older
  or round-robin-earlier capture.
* **Burst:** ``NUM_CH`` simultaneous hits while the FIFO holds
  ``FIFO_DEPTH`` words are all kept (in the capture registers) and written,
  provided no channel strobes again before its register is drained.

Losses
======

==============================================  ==============================================
case                                            what happens
==============================================  ==============================================
strobe while the channel's register is          hit lost; pending count and ``lost_count``
full and not drained in that cycle              step; status and epoch words before the next
                                                hit word
FIFO full                                       no push; capture registers hold; hits lost
                                                only by the rule above; no FIFO word dropped
ring without space (``next_ptr + 1``            ``wr_req`` not raised; FIFO fills; as above
equals ``rd_ptr``, or ``rd_ptr`` at
or above ``BUF_DEPTH``)
pending count above ``2**26 - 1``               status word carries ``2**26 - 1``;
                                                ``lost_count`` still counts every hit
``lost_count`` at ``2**32 - 1``                 holds
strobe sampled at an edge with ``rst_n`` low    ignored, not counted
reset in operation                              captures, FIFO words, the pending request and
                                                the pending count discarded, not counted;
                                                ``lost_count``, ``fifo_hwm``, ``ring_wr_ptr``
                                                restart at 0
``wr_gnt`` without ``wr_req``                   ignored
``rd_ptr`` moved backward or past the           interface violation, flagged by the checker;
write pointer                                   unread words may then be overwritten
==============================================  ==============================================

FIFO
====

``FIFO_DEPTH`` words of flops in the memory wrapper ``eb_fifo_mem`` (write
port, combinational read port), with read and write pointers of
``log2(FIFO_DEPTH) + 1`` bits whose top bit tells full from empty.
``fifo_hwm`` in cycle n+1 is the larger of ``fifo_hwm(n)`` and
``count(n)``; it resets to 0 and reaches ``FIFO_DEPTH`` when the FIFO was
full.

Triple modular redundancy
=========================

With ``TMR_CTRL`` = 1 every register below is an ``ns_tmr_reg``: three
replicas, one voter per replica, voter refresh when not enabled. The
timestamp counter gives each replica its own incrementer fed by its own
voter; the other registers compute one next state from voter 0 for all
replicas. A single upset in any replica, at any cycle, leaves every port
cycle for cycle unchanged except ``tmr_err``, which pulses in the next
cycle. ``make elab`` counts the replicas and voters after a flattened
synthesis.

===========================  ===============  ===============  ================================
register                     unit             instance         bits per replica
===========================  ===============  ===============  ================================
timestamp counter            eb_timestamp     ``u_time_tmr``   44
capture valid bits           eb_capture       ``u_valid_tmr``  ``NUM_CH``
age matrix                   eb_age_arb       ``u_age_tmr``    ``NUM_CH * (NUM_CH - 1)``:
                                                               the diagonal is always 0
                                                               and not stored; bit
                                                               ``i*(NUM_CH-1) + j`` is
                                                               ``older[i][j]`` for j < i,
                                                               bit ``i*(NUM_CH-1) + j - 1``
                                                               for j > i (``eb_pkg``'s
                                                               ``age_matrix_bit``)
round-robin pointer          eb_age_arb       ``u_rr_tmr``     log2(``NUM_CH``), rounded up
pick register                eb_age_arb       ``u_pick_tmr``   1 + log2(``NUM_CH``), rounded
                                                               up: valid, then the channel
packer state                 eb_packer        ``u_state_tmr``  status open, epoch known,
                                                               known epoch (30), pending
                                                               count (26), strobes into
                                                               full registers in the last
                                                               cycle (log2(``NUM_CH`` + 1),
                                                               rounded up) and whether one
                                                               of them was drained (1)
lost-hit total               eb_packer        ``u_lost_tmr``   32
FIFO pointers                eb_fifo          ``u_ptr_tmr``    2 x (log2(``FIFO_DEPTH``) + 1)
FIFO high-water mark         eb_fifo          ``u_hwm_tmr``    log2(``FIFO_DEPTH``) + 1
write request, ring pointer  eb_ring_writer   ``u_ring_tmr``   1 + ``ADDR_W``
===========================  ===============  ===============  ================================

In ``ns_tmr_reg`` the replicas are one packed register ``replica_q``;
replica i is bits ``i*WIDTH +: WIDTH``. Unit instances in ``evt_builder``:
``u_timestamp``, ``u_capture``, ``u_age_arb``, ``u_packer``, ``u_fifo``
(storage ``u_fifo.u_mem``), ``u_ring_writer``.

Unprotected registers, and what one upset in one of them can do:

===========================  =====================================================
register                     effect of one upset
===========================  =====================================================
capture timestamp, height    one hit word with a wrong fine timestamp or height, or
                             a needless epoch word for a wrong epoch
FIFO storage                 one buffer word with one wrong bit (a wrong type bit
                             can turn it into another type, or empty)
``ring_level`` register      one wrong output for one cycle
``tmr_err`` register         one spurious ``tmr_err`` pulse
===========================  =====================================================

With ``TMR_CTRL`` = 0 each protected register is one flop and no voter;
``tmr_err`` stays low.

Reset
=====

``rst_n`` low clears at once: the capture valid bits, the age matrix, the
round-robin pointer, the packer state (no epoch known, no status open,
pending count 0, known epoch 0, no loss of the last cycle), ``lost_count``, the FIFO pointers and
``fifo_hwm``, ``wr_req``, the ring pointer, ``ring_level`` and ``tmr_err``;
the timestamp counter loads ``TS_RESET``. ``wr_req`` goes low
asynchronously. Capture timestamps and heights and the FIFO storage are
not reset; nothing reads them before they are written.

Units and interfaces
====================

Each unit is one module in ``rtl/evt_builder/``. Between units, signals are
named ``source_destination_meaning_stage``: units ``ts``, ``cap``, ``arb``,
``pack``, ``fifo``, ``ring``, or ``all`` for several destinations; stages
``c`` (the capture registers as they stand in this cycle), ``p`` (the
packer's push decision), ``f`` (the FIFO as it stands), ``w`` (the write
port's acceptance), ``q`` (state with no pipeline stage).

==============  ================================================================
unit            function
==============  ================================================================
eb_pkg          word types and formats, fixed widths, capture entry, latency
                bound function
eb_timestamp    44-bit timestamp counter
eb_capture      one capture register per channel, loss detection
eb_age_arb      age matrix, round-robin pick of the oldest capture, made one
                cycle ahead into the pick register
eb_packer       status, epoch and hit words, loss counts
eb_fifo_mem     FIFO storage wrapper (flops)
eb_fifo         FIFO pointers, full, count, head word, high-water mark
eb_ring_writer  write request, ring pointer, space check, ``ring_level``,
                ``tmr_err``
evt_builder     top, wiring only, parameter checks
==============  ================================================================

==========================  =====================  ======================================
signal                      type                   meaning
==========================  =====================  ======================================
``ts_cap_time_c``           44                     ``T(n)``
``cap_arb_valid_c``         ``NUM_CH``             ``V(n)``
``cap_arb_load_c``          ``NUM_CH``             channels capturing in this cycle
``hit_strobe`` (to arb)     ``NUM_CH``             the port: this cycle's new captures for
                                                   the next pick
``cap_pack_entry_c``        ``capture_t`` x        every register's timestamp and height
                            ``NUM_CH``
``cap_pack_busy_c``         ``NUM_CH``             strobes into full registers; lost
                                                   unless drained in this cycle
``arb_pack_grant_c``        ``NUM_CH``             picked channel, one-hot or zero, from
                                                   the pick register and the valid bits
``arb_pack_channel_c``      4                      its number
``pack_all_drain_p``        ``NUM_CH``             hit word pushed: drain, one-hot or zero
``pack_fifo_push_p``        1                      a word is pushed
``pack_fifo_word_p``        32                     the word
``fifo_pack_full_f``        1                      ``count(n) = FIFO_DEPTH``
``fifo_ring_head_f``        32                     the head word
``fifo_ring_count_f``       log2(FIFO_DEPTH)+1     ``count(n)``
``ring_fifo_pop_w``         1                      write accepted, head leaves
``*_ring_tmr_err_*``        1 each                 replica disagreement, per unit
==========================  =====================  ======================================

Assertions
==========

Bound checker modules (``rtl/evt_builder/chk/``) hold the concurrent
assertions; every simulation binds them with assertions on.

===============  ==============================================================
checker          properties
===============  ==============================================================
eb_capture_chk   a capture loads ``T(n)`` and the height; a strobe is captured
                 exactly when its register is empty or drained and reported as
                 a strobe into a full register otherwise; a drained register
                 was full
eb_arb_chk       grant one-hot or zero, only to a full channel, and present
                 whenever a channel is full; ``older`` never set both ways or on
                 the diagonal (not stored, so zero by construction), and set
                 only between full channels; a granted
                 capture's timestamp is not later than any other full capture's;
                 the round-robin pointer one past the last drained channel
                 (``a_rr_pointer``)
eb_pack_chk      no push into a full FIFO; a hit word only in its known epoch;
                 fine timestamps of hit words never decrease within an epoch;
                 an open status word is followed by its epoch word, then its
                 hit word; after a loss, no hit word before a status word;
                 status counts never zero; type never ``00``; a push whenever a
                 capture is picked and the FIFO has room; at most three words
                 between two hit words
eb_fifo_chk      no push when full, no pop when empty; count within
                 0..``FIFO_DEPTH`` and equal to pushes minus pops; high-water
                 mark at least the count
eb_top_chk       ``wr_req`` held until ``wr_gnt`` with stable ``wr_addr`` and
                 ``wr_data``; no ``wr_req`` during reset; ``wr_data`` type never
                 ``00``; granted addresses step through the ring in order; no
                 write to an address from ``rd_ptr`` up to the write pointer,
                 and one word left free; fine timestamps of written hit words
                 never decrease within an epoch and no hit word is written
                 before an epoch word; ``rd_ptr`` only moves forward, at most
                 to the write pointer, also when it comes back into the ring
                 after a value outside it; no ``wr_req`` before cycle
                 ``LATENCY_MIN`` - 1; a request only with a word in the FIFO
                 and never for the ring's last free word
eb_ring_chk      ``tmr_err`` high exactly in the cycle after a replica
                 disagreement of any unit
===============  ==============================================================

Formal proofs
=============

``make formal`` proves the control properties below with SymbiYosys in
prove mode (unbounded, k-induction), from four harnesses in
``tests/evt_builder/formal``, one ``.sby`` file each. A harness writes each
property as a clocked one-expression assertion over its own record (a
reference write pointer, the readout position, counts) and reads internal
signals by hierarchical name where a property is about them. The target
fails unless every task's status is PASS; a task stops at 100 seconds.

=====  =========================================  =================  =================
no.    property                                   harness: tasks     parameters
=====  =========================================  =================  =================
1      ``wr_req`` holds, with ``wr_addr`` and     block: all six     full, odd, pow2
       ``wr_data``, until ``wr_gnt``
2      no ``wr_req`` in reset, nor in the first   block: all six     full, odd, pow2
       ``LATENCY_MIN`` cycles with ``rst_n``
       high (before cycle 2)
3      the write address is the next ring         block: all six     full, odd, pow2
       address, wrapping at ``BUF_DEPTH``;
       ``ring_wr_ptr`` equal to it
4      a write leaves one word free ahead of      block: all six     full, odd, pow2
       the readout; a watched address is never
       written while its word is unread
5      FIFO: no push when full, no pop when       block: all six     full, odd, pow2
       empty; the count is pushes minus pops,
       within 0..``FIFO_DEPTH``
6      grant one-hot or zero, only to a full      block: all six;    full, odd, pow2;
       channel, present whenever a channel is     arb: all four      ch16, ch5
       full (from any state: from the second
       cycle on, once the pick register has
       loaded), with its number
7      no age-matrix entry set both ways or on    block: all six     full, odd, pow2
       the diagonal; entries only between full
       channels
8      the matrix recovers from any state: a      arb: all four      ch16, ch5
       pair of channels of which one has
       captured since is consistent; the
       diagonal is clear from the first matrix
       write on
9      no word of type ``00`` pushed or offered   block: all six     full, odd, pow2
10     a word is pushed whenever a channel is     block: all six;    full, odd, pow2
       full and the FIFO is not; at most three    odd and pow2
       words between two hit words                (three words)
11     one upset in any replica bit of any TMR    tmr: odd, pow2     odd, pow2
       register, in any cycle, changes no port
       but ``tmr_err``, which is high exactly
       in the cycle after it
12     drain bound: no capture register stays     live: tmr1, tmr0   live
       full for 18 cycles while the readout
       keeps up and every request is granted
       within two cycles
=====  =========================================  =================  =================

Parameter sets (``TS_RESET`` puts a counter or epoch rollover four cycles
after reset, inside the base case):

======  ========  ======  ============  ===========  ========  ==============
set     NUM_CH    PH_W    FIFO_DEPTH    BUF_DEPTH    ADDR_W    TS_RESET
======  ========  ======  ============  ===========  ========  ==============
full    16        12      32            4096         12        ``2**44 - 4``
odd     3         2       4             5            3         ``2**44 - 4``
pow2    2         2       2             8            3         ``2**14 - 4``
ch16    16        1       \-            \-           \-        \-
ch5     5         1       \-            \-           \-        \-
live    2         1       2             5            3         ``2**14 - 4``
======  ========  ======  ============  ===========  ========  ==============

The block tasks run with ``TMR_CTRL`` 1 and 0 at each of full, odd and
pow2, the arb tasks at each of ch16 and ch5, the live tasks at live; the
tmr tasks need ``TMR_CTRL`` 1. The odd ring is not a power of two and its
round robin wraps at three channels; pow2 fills ``2**ADDR_W`` exactly.

=========  =====================  =====  =========================================
harness    engine                 depth  task: time of one run (s)
=========  =====================  =====  =========================================
block      ``smtbmc yices``       4, 16  full_tmr1 23, full_tmr0 16, odd_tmr1 15,
                                         odd_tmr0 18, pow2_tmr1 8, pow2_tmr0 6
arb        ``smtbmc yices``       8      ch16_tmr1 10, ch16_tmr0 9, ch5_tmr1 1,
                                         ch5_tmr0 1
tmr        ``smtbmc bitwuzla``    4      odd 13, pow2 11
live       ``smtbmc yices``       24     tmr1 21, tmr0 7
=========  =====================  =====  =========================================

Depth is the base case and the induction step; the block harness uses 4 at
full and 16 at the reduced sets, the live harness more than the bound, so
that the induction window holds a whole stay of a capture. Times are sby's
clock time from the status file, one task at a time on a shared 8-core
machine under a load of about 14; all fourteen tasks took 160 s.

Assumptions. ``eb_formal_arb`` assumes nothing: flops start in any state,
replicas disagreeing included, and ``rst_n`` and every input are free in
every cycle; the harness drains the picked channel or none, as the packer
does. The other harnesses assume ``rst_n`` low in the first cycle and leave
it free after. ``eb_formal_block`` further assumes a watched address that is
any value but the same in every cycle, and a readout that moves ``rd_ptr``
only forward, from its last position inside the ring at most to the write
pointer; a pointer at or above ``BUF_DEPTH`` is allowed at any time and
leaves the readout where it was. Hits, heights and ``wr_gnt`` (with or
without a request) are free. ``eb_formal_tmr`` leaves every input free.
``eb_formal_live`` assumes ``rd_ptr`` equal to ``ring_wr_ptr`` (the readout
keeps up) and a grant within two cycles of any pending request. The
asynchronous reset is modelled with Yosys ``async2sync``, so the proofs see
reset change at clock edges only.

Upsets. ``eb_formal_tmr`` holds two instances with the same inputs. After
flattening, the script lists with ``mutate -list`` the output bits of every
``replica_q`` flop of the second instance (492 at odd, 462 at pow2: every
bit of the three replicas of all ten registers of the TMR table; the pick
register's bits make up for the age matrix's diagonal at both sets) and puts
an inverter on each, active when the input ``upset_sel`` equals its number;
the task stops with an error unless the count is exactly that.
Inverting a replica for one cycle is what an upset does here, since every
replica reloads from its voter or its next state at the next edge. With
``upset_sel`` free, one bit can be upset in every cycle, so a trace holds
any number of upsets, never two in one cycle.

Helper invariants, proved in the same tasks, make the properties
inductive. Block: the harness pointers stay in the ring; a request has its
word in the FIFO and a free word ahead of the readout; every FIFO word is
typed; the watched word is unread exactly when it lies from the readout up
to the write pointer; the age matrix relates full channels only and (odd
and pow2) is transitive; the packer state fits the words since the last hit
word (odd and pow2). Tmr: the clean instance's replicas agree; the other
differs from it in at most one replica of each register; full capture
registers, FIFO words and the ring level are equal. Live: the write pointer
in the ring, the FIFO count in range, a request only with a word, the age
matrix consistent, the grant wait below its period.

The harness assertions and the bound checker assertions of each property:

=====  ============================================  ==============================================
no.    harness assertions                            bound checker assertions
=====  ============================================  ==============================================
1      ``a_port_hold``                               eb_top_chk: ``a_wr_req_held``
2      ``a_reset_no_req``, ``a_reset_quiet``         eb_top_chk: ``a_no_req_in_reset``,
                                                     ``a_no_req_after_reset``
3      ``a_ring_order``                              eb_top_chk: ``a_wr_addr_order``
4      ``a_ring_one_free``, ``a_ring_no_overwrite``  eb_top_chk: ``a_ring_no_overwrite`` (with
                                                     ``rd_ptr`` inside the ring),
                                                     ``a_ring_one_free``, ``a_req_has_word``,
                                                     ``a_rd_ptr_from_last`` (also across a
                                                     pointer outside the ring)
5      ``a_fifo_no_overflow``,                       eb_fifo_chk: ``a_no_push_full``,
       ``a_fifo_no_underflow``, ``a_fifo_count``     ``a_no_pop_empty``, ``a_count``
6      ``a_arb_one_hot0``, ``a_arb_full_only``,      eb_arb_chk: ``a_grant_onehot0``,
       ``a_arb_present``, ``a_arb_channel``,         ``a_grant_full``, ``a_grant_present``,
       ``a_any_*``                                   ``a_grant_oldest_rr`` (channel number)
7      ``a_arb_matrix``                              eb_arb_chk: ``a_matrix_consistent``,
                                                     ``a_matrix_full_only``
8      ``a_recover_pairs``, ``a_recover_diagonal``   none (recovery from any state; every
                                                     simulation starts the matrix from reset)
9      ``a_type_push``, ``a_type_offered``           eb_pack_chk: ``a_word_typed``;
                                                     eb_top_chk: ``a_wr_data_typed``
10     ``a_pack_progress``,                          eb_pack_chk: ``a_push_when_room``,
       ``a_pack_words_per_hit``                      ``a_words_per_hit``
11     ``a_tmr_ports_equal``, ``a_tmr_err_clean``,   eb_ring_chk: ``a_tmr_err_next`` (the flag;
       ``a_tmr_err_upset``                           the ports need two instances: the tests
                                                     upset replicas through VPI and compare
                                                     with the model)
12     ``a_live_drain_bound``                        none (it holds only with the harness's
                                                     readout and grant assumptions)
=====  ============================================  ==============================================

Faulty copies of the RTL, run once and not kept, make these tasks fail: a
space check that ignores a readout pointer outside the ring (property 4),
a space check against the present pointer instead of the next, or a ring
pointer that wraps one address late (helper: room ahead of the readout); a
ring register that reloads while its request waits and drops it (1); a
full flag one word late (5); the head read at the write pointer (9); a
request without a word left, or a push without a pick (2); a status word
that does not open, or an epoch word that records no epoch (helpers of
10); the arbiter without its fallback pool or without the round robin's
wrap (6, from any state); a new capture made older than the waiting ones
(8), a matrix not rewritten on a drain (8); replicas without voter
refresh, a voter reading its own replica, one register's disagreement not
reported (11). A drain bound of 14 fails (12). Equivalent faults: the
FIFO's guard against a push when full (the packer never pushes then), the
ring register's hold term or its enable alone, and the arbiter's fallback
pool from reset.

Words per capture. Property 10 bounds the words between two hit words at
three, not two: a capture whose epoch is not the known one gets an epoch
word; a loss counted in the next cycle then puts a status word before its
hit word, and the status word leaves no epoch known, so a second epoch word
follows. A capture can thus put four words into the stream (epoch, status,
epoch, hit), and the drain bound of property 12, two cycles per word for
four words of each of the two channels plus two, counts four. With three
words per capture the bound would be 14, and the base case finds a capture
full for 14 cycles. The latency bound of the section Latency counts the
same four words.

Not proved. The latency bound of the section Latency, the oldest-first
order of the grant and the time order of the words, the packer's sequence
and counts, ``lost_count``, ``fifo_hwm`` and the FIFO's word order are
checked in simulation by the bound checkers only. The TMR proof at the
full sizes took 140 s and the drain bound at three channels 125 s, over
the time a CI task may take, so neither is a task; the block proof at the
full sizes leaves out property 10's word count and the transitivity helper,
whose induction did not finish in 100 s there. No harness injects more than
one upset in one cycle.

Verification
============

The reference model and tests in ``tests/evt_builder`` are written from
this document, not from the RTL: hit strobes in, the word stream, its ring
addresses and the loss counts out, cycle for cycle, with a grant driver
that mimics nibble_scrub's frame; and an integration test with nibble_scrub
and its behavioural SRAM that decodes the buffer back into hits. The tests
measure the sustained words per frame without loss and the worst strobe to
``wr_req`` latency against the bound above.

Test plan and cover points
==========================

``make coverage-evt_builder`` runs the block's tests once, merges the
coverage data of every simulation with ``verilator_coverage`` and fails
below 90 % of the design's line points or 90 % of its branch points, or if
a cover point below was never hit, exactly as for nibble_scrub (see the
specification of nibble_scrub, "Test plan and cover points"): checkers carry
no line or branch points, a point counts once per build it is elaborated
under (the arbiter and packer unit benches, the block at both test
configurations and near the timestamp rollover, and the block through
nibble_scrub at two configurations), and a cover point counts as hit when
any build hits it. The shared primitives ``ns_tmr_reg`` and
``ns_majority`` are in the block's file list, so their points count here,
including the instances inside nibble_scrub in the integration builds.
Excluded, its region marked in the source with its reason: the constant
functions of ``eb_pkg``, which no process calls.

Cover points are ``cover property`` statements in the bound checkers of
"Assertions", and in ``eb_ring_chk``, bound to ``eb_ring_writer``, which
holds cover points only (the write-port rules are asserted by
``eb_top_chk``). Each observes the design's own signals, in places with
the checker's record of the sequence (status, epoch, hit) beside them.

==============================  ================================  ==================================================
feature or case                 tests                             cover points (checker)
==============================  ================================  ==================================================
strobe into a full register,    over-rate bursts, random          ``c_hit_lost``, ``c_several_lost`` (capture)
not drained: hit lost           traffic, ring full
drain and new capture in the    over-rate (one channel every      ``c_capture_on_drain`` (capture)
same cycle                      cycle)
every channel in one cycle      all channels in one cycle,        ``c_all_channels_capture`` (capture)
                                burst on a full FIFO
FIFO full                       burst on a full FIFO, ring full,  ``c_fifo_full``, ``c_full_and_pop``,
                                over-rate                         ``c_hwm_full`` (fifo); ``c_push_held_full``
                                                                  (pack)
push and pop in one cycle       sustained rate, random traffic    ``c_push_and_pop`` (fifo)
ring full, readout stalled      ring full, random traffic         ``c_ring_full`` (ring)
``rd_ptr`` at or above          readout pointer out of the ring   ``c_rd_ptr_out_of_ring`` (ring)
``BUF_DEPTH``                   (small configuration, checkers
                                bound)
grant held off; a new request   every block test; sustained rate  ``c_req_held``, ``c_back_to_back`` (ring)
right after a grant
``wr_gnt`` without ``wr_req``   bad grants                        ``c_gnt_without_req`` (ring)
ring wraps; readout pointer     ring full, random traffic, ring   ``c_ring_wraps``, ``c_level_wraps`` (ring)
above the write pointer         wrap through nibble_scrub
every word type                 every word type (packer),         ``c_push_hit``, ``c_push_epoch``,
                                single hits, over-rate            ``c_push_status`` (pack); ``c_write_hit``,
                                                                  ``c_write_epoch``, ``c_write_status`` (top)
epoch insertion: a new epoch,   epoch rollover, random            ``c_epoch_changed``, ``c_epoch_after_status``
the epoch after a status word   insertion (packer), over-rate     (pack)
status insertion: losses in     every word type (packer),         ``c_loss_in_status_cycle``,
its cycle and while it is open  over-rate, pending count          ``c_loss_while_status_open`` (pack)
                                saturates
round robin among same-cycle    same-cycle round robin            ``c_same_cycle_candidates``,
captures; pick below the        (arbiter), all channels in one    ``c_rr_pick_wraps`` (arb)
pointer                         cycle
round-robin pointer wraps       all channels in one cycle,        ``c_rr_pointer_wraps`` (arb)
                                same-cycle round robin
an older capture before a       oldest first (arbiter), random    ``c_age_before_rr`` (arb)
younger one at the pointer      traffic
no candidate among full         no-candidate fallback (arbiter)   ``c_no_candidate`` (arb)
channels (forced)
pending count saturates         pending count saturates (both     ``c_pending_saturates``, ``c_status_count_max``
(forced)                        configurations), counts           (pack)
                                saturate (packer, through
                                nibble_scrub)
``lost_count`` saturates        lost-hit total saturates (both    ``c_lost_total_saturates`` (pack)
(forced)                        configurations), counts
                                saturate (packer, through
                                nibble_scrub), lost-count
                                saturation without checkers
timestamp wraps at ``2**44``    block near the rollover           ``c_timestamp_wraps`` (top)
strobe during reset             every block test (strobes while   ``c_strobe_in_reset`` (capture)
                                ``rst_n`` is low)
reset with state pending        reset in operation, reset with    ``c_reset_captures_waiting`` (capture),
                                state pending, random initial     ``c_reset_loss_pending`` (pack),
                                state                             ``c_reset_fifo_words`` (fifo),
                                                                  ``c_reset_req_pending`` (ring)
upset in a triplicated          TMR upsets (block), replica       ``c_upset_timestamp`` (top), ``c_upset_valid``
register                        upsets (arbiter, packer)          (capture), ``c_upset_age``, ``c_upset_rr``
                                                                  (arb), ``c_upset_state``, ``c_upset_lost``
                                                                  (pack), ``c_upset_ptr``, ``c_upset_hwm``
                                                                  (fifo), ``c_upset_ring`` (ring)
``rd_ptr`` moved backward or    readout pointer violations:       ``c_rd_ptr_bad_move`` (top)
past the write pointer          each run must stop on
                                ``a_rd_ptr_forward``
==============================  ================================  ==================================================

A reset "with X pending" has ``rst_n`` sampled high with X at one rising
edge and low at the next. ``c_rd_ptr_bad_move`` is sampled at the falling
edge of the cycle of the move, since the assertion that flags it stops the
simulation at the next rising edge, as for nibble_scrub's dropped requests.

Forced states. Four cover points are reached only from a state the test
loads. ``c_pending_saturates``, ``c_status_count_max`` and
``c_lost_total_saturates`` take ``2**26`` or ``2**32`` losses: the pending
count and the lost-hit total are raised to a few below their limits in
every replica, in the packer checker's own counts and in the model alike
(in a cycle in which no word is pushed, or just after a rising edge in the
packer bench), and real losses then take them over the limit.
``c_no_candidate`` needs upsets in two replicas of the age matrix; the
arbiter bench loads a matrix with no candidate into all three.

The unprotected registers have no cover point, since their upset tests run
without the checkers (which see the upset capture or FIFO word and would
stop the run): an upset in a waiting capture's height, fine timestamp and
epoch bits, in three FIFO words (a height bit, each type bit), in
``ring_level`` and in ``tmr_err``, each compared cycle for cycle with the
model upset alike, give the effects of the table in "Triple modular
redundancy": one wrong hit word, or a needless epoch word for the wrong
epoch and one for the true epoch after it; one word written with one wrong
bit (an empty word, a status word); ``ring_level`` wrong for one cycle; one
``tmr_err`` pulse.

One ``make coverage`` run (in CI, from a clean clone) merged 19
simulations for this block: 98.0 % of the line points (580 of 592), 100 %
of the branch points (174 of 174) and all 50 cover points. The missed
points, none of them excluded, are all in ``ns_tmr_reg``, which the block's
file list names and whose points in the integration builds therefore
count here too:

* the voter-refresh arm in instances whose enable is tied high, which
  therefore never refresh from their voters: the timestamp counter
  ``u_time_tmr`` (5 points, one per parameter set and build), and in the
  integration builds nibble_scrub's frame ring, memory command and
  pipeline token registers (5 points);
* nibble_scrub's initialization flag in the integration builds (2 points),
  since their bench top ties ``init_req`` low.

Implementation
==============

sky130hd, one clock at 50 MHz (20 ns period), slow (ss, 100 C, 1.60 V)
and fast (ff, -40 C, 1.95 V) corners, ``sky130_fd_sc_hd__buf_4`` driving
every input and 15 fF on every output (``flow/evt_builder/``). Every port but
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

One layout run at the defaults, ``make pnr-evt_builder``:

================================  ============================================
figure                            value
================================  ============================================
``flow/pnr_check.py``             PASS
routed nets                       14,385, none unrouted
router DRC violations             0
setup slack, slow / fast          +1.255 ns / +9.659 ns
hold slack, slow / fast           +0.520 ns / +0.114 ns
cells (without fill cells)        20,426, of them 5,952 tap cells and 801
                                  delay cells
flops                             3,241 (1,321 with reset; 1,920 without, with
                                  enable: the FIFO storage and the capture
                                  entries)
worst setup path, slow            ``u_packer.u_state_tmr.replica_q[47]$_DFF_PN0_/Q``
                                  ->
                                  ``u_age_arb.u_age_tmr.replica_q[477]$_DFF_PN0_/D``
worst setup path, fast            ``u_fifo.u_ptr_tmr.replica_q[13]$_DFF_PN0_/Q``
                                  -> ``wr_data[21]``
================================  ============================================

At the slow corner the worst path runs from a replica of the packer's state
through its voter and the packer's compare and drain logic into a replica of
the arbiter's age matrix, register to register; at the fast corner it is a
FIFO pointer replica to ``wr_data``. The routed netlist passes
``make gate-evt_builder`` (from X through reset, and the top-level test
against the model).

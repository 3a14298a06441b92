==============================================
cfg_bank: TMR configuration register bank
==============================================

.. contents::
   :local:
   :depth: 1

Overview
========

cfg_bank holds the spectrometer's configuration (thresholds, scrub enable,
modes) behind an AMBA APB4 slave, so that an upset in a configuration flop
heals itself. Every configuration bit is held in three replicas with a
majority voter per replica and voter refresh every cycle; the voted values
are the block's outputs. A write lock keeps stray writes out, an upset
monitor tells software that the replicas disagreed, and a set of read-only
status inputs lets the same bus read what other blocks report. The block
is usable alone; its outputs can drive nibble_scrub's ``scrub_en`` or the
settings of the other companion blocks.

::

     APB4 slave                                           status_in
   psel penable pwrite paddr                                  |
   pwdata pstrb pprot                                  +------v------+
        |                                              |  cb_status  |
   +----v-------------+  cfg write, data              |  registered |
   |    cb_apb_if     |------------+                  +------+------+
   |  setup / access  |            |                         |
   |  decode, errors  |     +------v-------+  cfg values     |
   |  read mux, PRDATA|<----| cb_cfg_regs  |-----------------+--> cfg_value
   |                  |     | NUM_REGS x   |                 |
   |                  |     | ns_tmr_reg   |--upset--+       |
   |                  |<----+--------------+         |       |
   |                  |  lock write  +---------+     |       |
   |                  |------------->| cb_lock |--upset--+   |
   |                  |<--locked-----|  TMR    |     |   |   |
   |                  |              +---------+  +--v---v-------+
   |                  |  monitor writes           | cb_upset_mon |
   |                  |-------------------------->| sticky bits  |
   |                  |<--------------------------| counter, TMR |--> upset_irq
   +--+------+-------++   monitor read-back       | irq enable   |
      |      |       |                            +--------------+
   prdata  pready  pslverr        (status read-back into cb_apb_if)

One clock, ``clk`` (50 MHz). One reset, ``rst_n``, active low, asserted
asynchronously; its deassertion must be synchronous to ``clk`` and comes
from the system's reset controller, as for nibble_scrub. ``rst_n`` is the
APB ``PRESETn`` and ``clk`` the APB ``PCLK``. The status inputs must be
synchronous to ``clk``; the block holds no synchronizer.

Reference: AMBA APB Protocol Specification, issue E (APB4 transfers,
``PSTRB``, ``PPROT``, ``PSLVERR``). TMR as in "A Portable, Compact, and
Fault-Tolerant Processor for Spaceflight Applications", section 4.1.

Parameters
==========

==================  ===================  ==============================================
name                default              rule
==================  ===================  ==============================================
``NUM_REGS``        16                   configuration registers, 1 to 32
``NUM_STATUS``      4                    status inputs, 1 to 32
``ADDR_W``          12                   ``paddr`` width, 9 to 32
``COUNT_W``         16                   upset counter width, 1 to 32
``TMR_CTRL``        1                    1: three replicas and voters; 0: one copy
``KEY``             ``32'h5AFE_C0DE``    unlock value; not all zeros, not all ones
``RESET_VALUES``    see below            ``NUM_REGS`` words: register n resets to word n
``WRITABLE_MASKS``  see below            ``NUM_REGS`` words: bit b of word n is 1 when
                                         bit b of register n is writable
==================  ===================  ==============================================

``RESET_VALUES`` and ``WRITABLE_MASKS`` are packed arrays of 32-bit words
(``cb_pkg::word_t [NUM_REGS-1:0]``): word n is bits ``32*n+31 : 32*n`` of
the flat value, so a command-line override is one number of
``32*NUM_REGS`` bits with register 0 in the lowest word. An illegal
parameter set stops elaboration with a message. ``KEY`` may not be all
zeros or all ones, so that a bus stuck at either level cannot unlock.

The defaults are ``cb_pkg::DEFAULT_RESET_VALUES`` and
``cb_pkg::DEFAULT_WRITABLE_MASKS``, cut to ``NUM_REGS`` words. They are
chosen so that the default build exercises reset values and read-only bits
in every register; a real instrument passes its own:

* reset value of register n: every byte equal to n (``32'h0101_0101 * n``);
* writable mask of register n: ``32'hFFFF_FFFF >> n``, so the top n bits
  are read-only.

==========  ==========  ===============  ===============
register    offset      reset value      writable mask
==========  ==========  ===============  ===============
0           ``0x000``   ``0x0000_0000``  ``0xFFFF_FFFF``
1           ``0x004``   ``0x0101_0101``  ``0x7FFF_FFFF``
2           ``0x008``   ``0x0202_0202``  ``0x3FFF_FFFF``
n           ``4*n``     ``n`` per byte   ``0xFFFF_FFFF >> n``
15          ``0x03C``   ``0x0F0F_0F0F``  ``0x0001_FFFF``
==========  ==========  ===============  ===============

Ports
=====

``cfg_value`` comes from the replica flops through a majority voter,
``prdata`` and ``upset_irq`` from flops. ``pready`` and ``pslverr`` are
combinational from the APB inputs and flops (zero wait states): ``pready``
is one AND gate, ``pslverr`` the address decode and the lock state. No
other path runs from an input to an output.

===============  =====  =======================  ==========================================
port             dir    width                    meaning
===============  =====  =======================  ==========================================
``clk``          in     1                        the one clock (APB ``PCLK``)
``rst_n``        in     1                        asynchronous assert, synchronous release
                                                 (APB ``PRESETn``)
``psel``         in     1                        APB ``PSEL``: this slave is selected
``penable``      in     1                        APB ``PENABLE``: access phase
``pwrite``       in     1                        APB ``PWRITE``: 1 write, 0 read
``paddr``        in     ADDR_W                   APB ``PADDR``: byte address
``pwdata``       in     32                       APB ``PWDATA``
``pstrb``        in     4                        APB ``PSTRB``: write byte lanes; must be
                                                 zero on reads
``pprot``        in     3                        APB ``PPROT``: accepted and not used
``prdata``       out    32                       APB ``PRDATA``
``pready``       out    1                        APB ``PREADY``: high in every access phase
``pslverr``      out    1                        APB ``PSLVERR``: error response
``status_in``    in     NUM_STATUS x 32          status words, synchronous to ``clk``
``cfg_value``    out    NUM_REGS x 32            voted value of every configuration
                                                 register; word n is register n
``upset_irq``    out    1                        upset interrupt, active high, level
===============  =====  =======================  ==========================================

``status_in`` and ``cfg_value`` are packed ``word_t`` arrays, word n in
bits ``32*n+31 : 32*n``.

Register map
============

Byte offsets within the slave's window of ``2**ADDR_W`` bytes. All
registers are 32 bits wide and word aligned. Configuration registers start
at offset 0, the status registers follow them directly, and the bank's own
registers sit at fixed offsets from ``0x100``, so that software finds them
whatever ``NUM_REGS`` and ``NUM_STATUS`` are. Every offset not in this
table is unmapped.

==================================  ===============  ======  =======================  ===================
offset                              name             access  fields                   reset
==================================  ===============  ======  =======================  ===================
``4*n``, n < NUM_REGS               ``CFG[n]``       RW      [31:0] value             ``RESET_VALUES[n]``
``4*(NUM_REGS+s)``, s < NUM_STATUS  ``STATUS[s]``    RO      [31:0] ``status_in[s]``  0
``0x100``                           ``LOCK``         KEY     [0] locked               1
``0x104``                           ``IRQ_EN``       RW      [0] enable               0
``0x108``                           ``UPSET_CFG``    W1C     [n] ``CFG[n]`` upset     0
``0x10C``                           ``UPSET_CTL``    W1C     [0] ``LOCK`` upset,      0
                                                             [1] ``IRQ_EN`` upset
``0x110``                           ``UPSET_COUNT``  WC      [COUNT_W-1:0] count      0
==================================  ===============  ======  =======================  ===================

Bits not named in the fields column read as zero and ignore writes.

Access types:

======  =============================================================================
type    behaviour
======  =============================================================================
RW      A write updates the writable bits in the strobed byte lanes; every other bit
        keeps its value. In ``CFG[n]`` the writable bits are those set in
        ``WRITABLE_MASKS[n]``; the others always read their reset value. In
        ``IRQ_EN`` bit 0 is writable (lane 0).
RO      Read only: every write is refused with ``pslverr``.
KEY     A write with all four lanes strobed and ``pwdata == KEY`` clears the lock;
        every other write with a nonzero ``pstrb`` (any other value, or fewer
        lanes) sets it.
W1C     A write clears each bit written as 1 in a strobed lane; a bit that its
        source sets in the same cycle stays set.
WC      A write clears the counter, whatever the data; an upset counted in the same
        cycle leaves it at 1.
======  =============================================================================

A write with ``pstrb`` all zero (legal in APB4) writes no byte: it gets the
same response as any other write to that address and changes nothing,
whatever the register's type.

Status registers
----------------

``cb_status`` samples every ``status_in`` word at every rising clock edge.
A read of ``STATUS[s]`` returns the word as sampled at the edge that
starts the transfer's setup phase, that is ``status_in[s]`` as it was in
the cycle before the setup phase. The status registers reset to 0.

APB transfers
=============

The slave takes every transfer in two cycles, a setup phase and an access
phase, with no wait state. The **setup phase** is a cycle with ``psel``
high and ``penable`` low; the **access phase** is the next cycle, with
``psel`` and ``penable`` high. ``pready`` is ``psel & penable``: high in
every access phase and nowhere else. ``pslverr`` is valid with ``pready``
and low in every other cycle.

Cycle by cycle, for a transfer with its setup phase in cycle S:

==========  ================================================================
cycle       what happens
==========  ================================================================
S           address decoded; for a read, the register's value (as it is in
            cycle S) goes into the read-data register at the end of the cycle
S+1         access phase: ``pready`` high, ``pslverr`` from the decode and the
            lock state; a write that is not refused takes effect at the end
            of the cycle
S+2         written value on ``cfg_value`` and in every read; the next
            transfer's setup phase may be this cycle
==========  ================================================================

``prdata`` is the read-data register. It loads in every cycle: in a setup
phase of a read with the addressed register's value (zero for an unmapped
or misaligned address), in every other cycle with zero. So, with a master
that keeps the protocol, ``prdata`` is zero except in the access phase of a
read that succeeds. The value read is
the one the register holds in the setup cycle, so a write just before
(access phase in S-1) is seen, and an upset counted in the access cycle of
a read is not yet in the value returned.

Read transfer, register ``R`` at address ``A``, then idle (``x``: any
value, ``v``: the value of ``R`` in cycle 1)::

   cycle       0      1      2      3
   phase       idle   setup  access idle
   psel       _______/~~~~~~~~~~~~~\______
   penable    ______________/~~~~~~\______
   pwrite     xxxxxxx\_____________/xxxxxx
   paddr      xxxxxxx< A           >xxxxxx
   pready     ______________/~~~~~~\______
   prdata     ______________< v    >______
   pslverr    ____________________________

Write transfer, then a back-to-back read of the same register (``d``: the
data written; ``R`` takes it at the end of cycle 2, the read's setup phase
in cycle 3 sees it)::

   cycle       0      1      2      3      4      5
   phase       idle   setup  access setup  access idle
   psel       _______/~~~~~~~~~~~~~~~~~~~~~~~~~~~\______
   penable    ______________/~~~~~~\______/~~~~~~\______
   pwrite     xxxxxxx/~~~~~~~~~~~~~\_____________/xxxxxx
   paddr      xxxxxxx< A                         >xxxxxx
   pwdata     xxxxxxx< d           >xxxxxxxxxxxxxxxxxxxx
   pstrb      xxxxxxx< 1111        X 0000        >xxxxxx
   pready     ______________/~~~~~~\______/~~~~~~\______
   prdata     ____________________________< d    >______
   pslverr    __________________________________________
   R          < old                X d

Error transfer: a write to a status register, or to a configuration
register while locked, or any access to an unmapped or misaligned
address. ``pslverr`` is high in the access phase, nothing changes, and a
read returns zero::

   cycle       0      1      2      3
   phase       idle   setup  access idle
   psel       _______/~~~~~~~~~~~~~\______
   penable    ______________/~~~~~~\______
   paddr      xxxxxxx< bad         >xxxxxx
   pready     ______________/~~~~~~\______
   pslverr    ______________/~~~~~~\______
   prdata     ____________________________

Rules the master must keep (APB4), each watched by the bound checker: a
transfer starts with a setup phase; the access phase is the cycle right
after it; ``paddr``, ``pwrite``, ``pwdata``, ``pstrb`` and ``pprot`` do not
change from setup to access; ``penable`` falls after the access phase,
since ``pready`` is always high there; ``pstrb`` is zero on reads. A
transfer in progress when ``rst_n`` falls is abandoned; after reset the
next transfer starts with a setup phase.

Should a master break them anyway, the slave stays safe: a cycle with
``psel`` and ``penable`` high that does not directly follow a setup phase
(a second access cycle, an access without setup, an access in the first
cycle out of reset) gets ``pready`` and ``pslverr`` and changes nothing.
The setup-phase flag loads at the edge that releases reset like at any
other, so a setup phase in the cycle before it counts; only an access
without one is refused.
The write itself is decoded from the access-phase ``paddr``, ``pwrite``,
``pwdata`` and ``pstrb``, so no registered copy of them exists that an
upset could turn into a write to another register.

``PPROT`` is accepted and ignored: the bank makes no distinction between
privileged and normal, secure and non-secure, or data and instruction
accesses. Write protection is the lock's job.

Error responses
===============

``pslverr`` is high in an access phase exactly when one of these holds; a
transfer answered with it changes nothing (no register, sticky bit,
counter or lock state) and reads as zero.

===============================================  ==================  =====================
case                                             direction           ``pslverr``
===============================================  ==================  =====================
``paddr[1:0]`` not zero (misaligned)             read and write      1
unmapped offset (not in the register map,        read and write      1
including any offset at or above ``0x114`` and
the words between the last status register and
``0x100``)
``STATUS[s]``                                    write               1
``CFG[n]`` while ``LOCK`` is set                 write               1
access phase not right after a setup phase       read and write      1
any other access phase                           read and write      0
===============================================  ==================  =====================

Reads never depend on the lock. Only configuration writes are locked:
``LOCK``, ``IRQ_EN``, ``UPSET_CFG``, ``UPSET_CTL`` and ``UPSET_COUNT`` take
writes at any time, so that interrupt handling needs no unlock. A write to
a writable register that happens to hit only read-only bits, or no strobed
lane, succeeds and changes nothing.

Write lock
==========

The lock is one bit, ``locked``, read at ``LOCK[0]``. It is set out of
reset. A write to ``LOCK`` with ``pstrb`` = ``4'b1111`` and ``pwdata`` =
``KEY`` clears it; a write to ``LOCK`` of any other value, or with any
other non-zero ``pstrb``, sets it again (a write with ``pstrb`` zero writes
nothing). While it is set every write to a ``CFG`` register is refused with
``pslverr``. Reading ``LOCK`` returns only the state, never the key.

A change of the lock takes effect at the end of the write's access phase,
so the next transfer already sees it, back to back or not. Software unlocks,
writes its configuration and locks again; a runaway write sequence is then
refused unless it happens to write ``KEY`` to ``LOCK`` first.

Upset monitor
=============

Every TMR register of the bank (each stored ``CFG`` register, the lock and
the interrupt enable) reports a disagreement when its three replicas are
not all equal. That signal is combinational from the replica flops and
seen at each rising clock edge:

* **Sticky bits.** A disagreement of ``CFG[n]`` seen at an edge sets
  ``UPSET_CFG[n]`` at that edge; a disagreement of the lock sets
  ``UPSET_CTL[0]``, of the interrupt enable ``UPSET_CTL[1]``. A bit stays
  set until software writes 1 to it; a set in the same cycle as the clear
  wins.
* **Counter.** ``UPSET_COUNT`` adds one at every edge at which any TMR
  register of the bank disagrees. Disagreements of several registers at
  the same edge count once. It stops at ``2**COUNT_W - 1``. A write to it
  clears it; a count at the same edge leaves it at 1.
* **Interrupt.** ``upset_irq`` is a flop loaded at every edge with
  ``IRQ_EN[0]`` AND (any bit of ``UPSET_CFG`` or ``UPSET_CTL`` set), both as
  they were in the cycle before that edge. It is high in cycle c+1 exactly
  when the enable and at least one sticky bit were set in cycle c.

A single-replica upset in cycle c (a flop flipped between the edges ending
cycles c-1 and c) is seen at the edge ending cycle c, where voter refresh
also heals it. It sets one sticky bit and counts once; the sticky bit is
set from cycle c+1, the counter one higher from cycle c+1, and with the
enable set ``upset_irq`` rises in cycle c+2. Upsets in two different
replicas of one bit in different cycles are two separate disagreements:
each is healed at its edge, neither changes ``cfg_value``, and the counter
counts two.

With ``TMR_CTRL`` = 0 no register disagrees: the sticky bits and the
counter stay zero.

Triple modular redundancy
=========================

With ``TMR_CTRL`` = 1 every configuration bit and the two control bits of
the bank are held in ``ns_tmr_reg``, the project's shared primitive (with
``ns_majority``, package ``ns_tmr_pkg``): three replicas, one voter per
replica, and voter refresh. Each replica loads its next value from its own
voter's output every cycle, with the write merged in when a write is
granted, so an upset lives for one cycle and upsets in different cycles
never add up. ``cfg_value``, the read-back and the lock decision all use
voted values.

Protected registers:

==================  ================  ==============================  =========================
register            unit              bits per replica                instance
==================  ================  ==============================  =========================
``CFG[n]``          cb_cfg_regs       32                              ``u_cfg_regs.gen_reg[n]
                                                                      .gen_stored.u_reg``
lock                cb_lock           1                               ``u_lock.u_lock_tmr``
interrupt enable    cb_upset_mon      1                               ``u_upset_mon
                                                                      .u_irq_en_tmr``
==================  ================  ==============================  =========================

Inside ``ns_tmr_reg`` the replicas are one packed register
``replica_q[NUM_REP-1:0][WIDTH-1:0]``, replica i in bits
``i*WIDTH +: WIDTH``, writable from the simulator; tests upset a single
replica by that name. In a ``CFG`` register, bit b of a replica is bit b of
the register.

Read-only bits of a ``CFG`` register take their reset value as next value
in every cycle, and ``cfg_value`` shows their reset value whatever the
replicas hold, so synthesis turns them into constants and removes their
flops from all three replicas at once. In RTL simulation their replica
flops exist: an upset there changes no output, is healed at the next edge
and is flagged like any other. A ``CFG`` register whose writable mask is
zero has no ``ns_tmr_reg`` at all (generate block ``gen_const``): it is a
constant, never disagrees, and its sticky bit stays zero.

A single upset in any one replica, at any cycle, leaves ``cfg_value``,
``pready``, ``pslverr`` and the read data of every register but
``UPSET_CFG``, ``UPSET_CTL`` and ``UPSET_COUNT`` cycle for cycle unchanged;
only those three registers and ``upset_irq`` show it. Two replicas of one bit
upset in the same cycle change the voted value; voter refresh then keeps
the wrong value, and the monitor shows the disagreement.

Replicas and voters carry ``keep`` attributes so that synthesis cannot
merge them. ``make elab`` counts them after a flattened synthesis: every
kept bit must be in all three replicas with three voters per register;
read-only bits are reported as constant and removed from all three.

Unprotected registers, and what one upset in one of them can do:

=========================  ==================================================
register                   effect of one upset
=========================  ==================================================
setup-phase flag           an access phase answered with ``pslverr`` and
(``cb_apb_if``)            its write refused; or, only if the master breaks
                           the protocol, one access accepted without setup
read-data register         one read returns a wrong value, or ``prdata``
                           is nonzero for one cycle outside a read
status registers           one status word wrong for one cycle
sticky bits                one sticky bit wrongly set (spurious interrupt)
                           or cleared (a report lost)
upset counter              a wrong count
interrupt flop             ``upset_irq`` wrong for one cycle
=========================  ==================================================

With ``TMR_CTRL`` = 0 every protected register is one flop without a
voter.

Reset
=====

``rst_n`` low sets at once: every ``CFG`` register to its reset value
(on ``cfg_value`` asynchronously), the lock (locked), the interrupt
enable (0), every sticky bit, the counter, ``upset_irq``, the status
registers, the read-data register (``prdata`` zero) and the setup-phase
flag. A transfer in progress is dropped; a write whose access phase has
not completed before reset is not performed. ``pready`` stays
``psel & penable`` during reset, with ``pslverr`` high beside it, since no
setup phase is recorded; nothing is written.

Units and interfaces
====================

Each unit is one module in ``rtl/cfg_bank/``; the file list is
``rtl/cfg_bank/cfg_bank.f``, which also names the shared TMR primitives in
``rtl/common/``. Between units, signals are named
``source_destination_meaning_stage``: units ``apb`` (cb_apb_if), ``regs``
(cb_cfg_regs), ``lock``, ``mon`` (cb_upset_mon), ``status``, or ``all`` for
several destinations; stages ``a`` (combinational in the APB access phase,
from the bus) and ``q`` (from flops).

==============  ================================================================
unit            function
==============  ================================================================
cb_pkg          data width, register offsets, register kinds and access types,
                default tables, the structs between units
cb_apb_if       setup and access phases, decode, ``pslverr``, byte lanes, write
                strobes to the other units, read mux and ``prdata``
cb_cfg_regs     ``NUM_REGS`` configuration registers in ``ns_tmr_reg``, voted
                values, per-register disagreement
cb_lock         lock bit in ``ns_tmr_reg``, key compare
cb_upset_mon    interrupt enable in ``ns_tmr_reg``, sticky bits, counter,
                ``upset_irq``
cb_status       ``NUM_STATUS`` status registers
cfg_bank        top, wiring and parameter checks only
==============  ================================================================

Inter-unit signals at the top:

========================  =====================  ==================================
signal                    type                   meaning
========================  =====================  ==================================
``apb_all_wdata_a``       ``wdata_t``            write data, lane bit mask, all
                                                 four lanes strobed
``apb_regs_wr_a``         NUM_REGS               granted write to ``CFG[n]``
``apb_lock_wr_a``         1                      granted write to ``LOCK``
``apb_mon_wr_a``          ``mon_wr_t``           granted write to ``IRQ_EN``,
                                                 ``UPSET_CFG``, ``UPSET_CTL`` or
                                                 ``UPSET_COUNT``
``regs_all_value_q``      NUM_REGS x ``word_t``  voted configuration values (also
                                                 ``cfg_value``)
``regs_mon_upset_q``      NUM_REGS               replicas of ``CFG[n]`` disagree
``lock_apb_locked_q``     1                      voted lock state
``lock_mon_upset_q``      1                      lock replicas disagree
``mon_apb_rd_q``          ``mon_rd_t``           monitor registers for read-back
``status_apb_value_q``    NUM_STATUS x           registered status words
                          ``word_t``
========================  =====================  ==================================

A granted write (``apb_*_wr_a``) is high in the access phase of a write
that is not refused and has at least one lane strobed; at most one of them
is high in a cycle. ``wdata_t`` holds ``data`` (``pwdata``), ``bit_en``
(``pstrb`` expanded to one bit per data bit) and ``full`` (all four lanes).
``mon_rd_t`` holds the interrupt enable, the sticky bits of ``UPSET_CFG``
(bits at and above ``NUM_REGS`` zero) and ``UPSET_CTL``, and the counter
zero-extended to 32 bits.

Unit port lists
---------------

::

   cb_apb_if #(NUM_REGS, NUM_STATUS, ADDR_W)
     in  clk, rst_n
     in  psel, penable, pwrite, paddr, pwdata, pstrb, pprot
     out prdata, pready, pslverr
     in  lock_apb_locked_q
     in  word_t [NUM_REGS-1:0] regs_all_value_q
     in  word_t [NUM_STATUS-1:0] status_apb_value_q
     in  mon_rd_t mon_apb_rd_q
     out [NUM_REGS-1:0] apb_regs_wr_a, apb_lock_wr_a, mon_wr_t apb_mon_wr_a
     out wdata_t apb_all_wdata_a

   cb_cfg_regs #(NUM_REGS, TMR_CTRL, RESET_VALUES, WRITABLE_MASKS)
     in  clk, rst_n
     in  [NUM_REGS-1:0] apb_regs_wr_a, wdata_t apb_all_wdata_a
     out word_t [NUM_REGS-1:0] regs_all_value_q
     out [NUM_REGS-1:0] regs_mon_upset_q

   cb_lock #(TMR_CTRL, KEY)
     in  clk, rst_n
     in  apb_lock_wr_a, wdata_t apb_all_wdata_a
     out lock_apb_locked_q, lock_mon_upset_q

   cb_upset_mon #(NUM_REGS, COUNT_W, TMR_CTRL)
     in  clk, rst_n
     in  [NUM_REGS-1:0] regs_mon_upset_q, lock_mon_upset_q
     in  mon_wr_t apb_mon_wr_a, wdata_t apb_all_wdata_a
     out mon_rd_t mon_apb_rd_q
     out upset_irq

   cb_status #(NUM_STATUS)
     in  clk, rst_n
     in  word_t [NUM_STATUS-1:0] status_in
     out word_t [NUM_STATUS-1:0] status_apb_value_q

Instance names at the top: ``u_apb_if``, ``u_cfg_regs``, ``u_lock``,
``u_upset_mon``, ``u_status``; the TMR instances are in the table above.

Assertions
==========

Bound checker modules (``rtl/cfg_bank/chk/``, file list ``chk.f``) hold the
concurrent assertions; every simulation binds them with assertions on.
Every property is off while ``rst_n`` is low and at time 0, except the reset
values, which are checked during reset.

================  ==============  ===========================================================
checker           bound to        properties
================  ==============  ===========================================================
cb_apb_chk        cfg_bank        APB master rules: an access phase only right after a
                                  setup phase, ``paddr``, ``pwrite``, ``pwdata``, ``pstrb``,
                                  ``pprot`` stable from setup to access, ``penable`` low
                                  after an access, ``pstrb`` zero on reads (an access in the
                                  first cycle out of reset without a setup phase before it
                                  fires too). Slave rules: ``pready`` exactly
                                  in access phases; ``pslverr`` only with ``pready``, and
                                  equal to the error table, from the checker's own decode
                                  and its own lock state kept from the bus; ``prdata`` zero
                                  outside the access phase of a successful read; a read of
                                  ``CFG[n]`` returns ``cfg_value[n]`` of its setup cycle;
                                  each word of ``cfg_value`` changes only in the cycle after
                                  a successful write to its address
cb_regs_chk       cb_cfg_regs     at most one register written per cycle; after a write the
                                  value is the old value with the written bits merged in
                                  under the mask and the lanes; without a write the value
                                  holds; read-only bits always equal their reset value;
                                  reset values during reset; no disagreement without replicas
cb_lock_chk       cb_lock         locked during reset; after a lock write, locked unless
                                  the write was ``KEY`` on all lanes; no change without a
                                  lock write
cb_mon_chk        cb_upset_mon    a sticky bit rises only after a disagreement of its
                                  register and falls only after a write of 1 to it; a
                                  disagreement always sets its bit; the counter steps by
                                  one after a disagreement, holds at its maximum, holds
                                  without one, and goes to 0 or 1 after a clear;
                                  ``upset_irq`` equals enable AND any sticky bit one cycle
                                  earlier; the enable changes only after a write to
                                  ``IRQ_EN`` lane 0
cb_apb_chk        cfg_bank        the formally proved rules (below), each also as a
(proved rules)                    concurrent assertion: a write changes only writable bits
                                  of strobed lanes of its register
                                  (``a_cfg_change_in_mask_and_lanes``); an access answered
                                  with ``pslverr`` changes no register, lock or enable
                                  (``a_error_changes_nothing``); the lock follows the key
                                  rule (``a_lock_key_rule``)
================  ==============  ===========================================================

Formal proofs
=============

``make formal-cfg_bank`` runs SymbiYosys in prove mode on two harnesses in
``tests/cfg_bank/formal/``; every task must end PASS within its 60 s limit.
The properties are immediate assertions on the harness's own copies of the
bus and register state, as the Yosys front end takes no sequences; each is
also a concurrent assertion in ``cb_apb_chk`` (above) or ``cb_mon_chk``.

===================  ==============================================  =========================================
harness, tasks       proves                                          parameters
===================  ==============================================  =========================================
``cb_bank.sby``      a write changes only the writable bits of the   defaults (16 registers, 4 status words,
full_tmr1,           strobed lanes of its register; an access        ``ADDR_W`` 12), and 3 registers with a
full_tmr0,           answered with ``pslverr`` changes no register,  table of the proof's own (one register
small_tmr1,          lock or interrupt enable; locked in reset; the  with no writable bit, one with a sparse
small_tmr0           lock changes only by the key rule               mask); each with and without TMR
``cb_tmr.sby``       an instance with one replica bit inverted in    3 registers, the table above; the script
small                any cycle drives the same outputs as a clean    fails unless it inserted one inverter per
                     one but for the upset reports, and each         replica bit (198)
                     disagreement sets its sticky bit at the next
                     edge
===================  ==============================================  =========================================

The APB master is free in both harnesses; nothing is assumed but a reset in
the first cycle.

Verification
============

The register model and the tests in ``tests/cfg_bank/`` are written from
this document, not from the RTL, by someone other than the designer. The
model predicts ``prdata``, ``pready``, ``pslverr``, ``cfg_value`` and
``upset_irq`` in every cycle from the APB stimulus, the status inputs and
the upsets the test injects. Tests start from random flop values
(Verilator ``--x-initial unique``) on fixed seeds, with the checkers bound.

Test plan and cover points
==========================

Coverage is measured as for nibble_scrub (its specification, "Test plan and
cover points"): ``make coverage-cfg_bank`` runs the block's tests once,
merges what that run wrote and fails below 90 % of the design's line points
(the block's own files and the TMR primitives its file list names) or
below 90 % of its branch points, or if any cover point below was never hit.
A point is counted once for each parameter set it is elaborated under.
Excluded from line coverage, each region marked in the source with its
reason: the constant functions of ``cb_pkg``, which run only at
elaboration, and the case items of ``cb_pkg::kind_access``, each of which
ends in a ``return``: the coverage instrumentation of Verilator 5.052 puts
a case item's counter after its return, so it never counts, though the
items run (the function is entered in every cycle, and the cover points of
every access type and error response show each outcome).

One ``make coverage-cfg_bank`` run merged 23 simulations: 91.2 % of the
line points (268 of 294), 96.8 % of the branch points (91 of 94) and all
64 cover points below. The missed points, none of them excluded:

* ``ns_tmr_reg``'s voter-refresh arm in every stored configuration register
  (26 line points, one per register and parameter set): ``cb_cfg_regs``
  enables its replicas in every cycle and merges the write or the voted
  value into their next value itself, so the arm is dead there; the same
  arm runs in the lock and interrupt-enable instances of the primitive;
* the decode's arm for a window above the bank's own registers at
  ``ADDR_W`` 9 (2 branch points, in the two builds with ``ADDR_W`` 9),
  where ``paddr`` has no bit above them;
* the counter's step at ``TMR_CTRL`` 0 (1 branch point), where nothing
  disagrees.

==================================  ==============================  ====================================================
feature or case                     tests                           cover points (checker)
==================================  ==============================  ====================================================
successful read of every register   reset values, masks and lanes,  ``c_read_cfg``, ``c_read_status``, ``c_read_lock``,
kind                                status sampling, random         ``c_read_irq_en``, ``c_read_upset_cfg``,
                                    traffic                         ``c_read_upset_ctl``, ``c_read_upset_count`` (apb)
successful write of every writable  masks and lanes, sticky bits    ``c_write_cfg``, ``c_write_lock``,
kind, in some lanes and in none     and counter, random traffic     ``c_write_irq_en``, ``c_write_upset_cfg``,
                                                                    ``c_write_upset_ctl``, ``c_write_upset_count``,
                                                                    ``c_write_no_lanes`` (apb); ``c_write_some_lanes``
                                                                    (regs)
every APB error response (each row  error responses, random         ``c_error_misaligned_read``,
of the error table)                 traffic, broken-master runs     ``c_error_misaligned_write``,
                                    with the checkers               ``c_error_unmapped_read``,
                                                                    ``c_error_unmapped_write``,
                                                                    ``c_error_status_write``, ``c_error_locked_write``,
                                                                    ``c_error_no_setup`` (apb)
writes to read-only bits and to a   masks and lanes, custom         ``c_write_read_only_bits``, ``c_write_constant_reg``
register with no writable bit       tables, error responses         (regs); ``c_error_status_write``,
(accepted, nothing changes); to                                     ``c_error_unmapped_write`` (apb)
read-only and unmapped addresses
(refused)
each register's reset value read    reset values                    ``c_reset_value_read_every_cfg``,
                                                                    ``c_reset_value_read_every_bank_reg`` (apb)
write lock: unlocked by ``KEY``,    lock and keys, random traffic   ``c_unlock``, ``c_unlock_again``,
locked by another value or fewer                                    ``c_lock_by_value``, ``c_lock_by_lanes``,
lanes, unlocked again                                               ``c_relock`` (lock)
voter refresh heals a               single upset in every bit,      ``c_upset_healed``, ``c_upset_in_write`` (regs);
single-replica upset, also in the   replicas in different cycles,   ``c_upset_healed`` (lock); ``c_irq_en_upset_healed``
cycle of a write to the register    random traffic                  (mon)
two replicas of one register upset  two replicas in the same        ``c_two_replicas_same_cycle`` (regs)
in the same cycle                   cycle, with the checkers
sticky bits set by each kind of     sticky bits and counter, upset  ``c_sticky_cfg_set``, ``c_sticky_lock_set``,
register, cleared, set and cleared  sweeps                          ``c_sticky_irq_en_set``, ``c_sticky_cleared``,
at one edge                                                         ``c_sticky_set_wins`` (mon)
interrupt raised, masked, dropped   interrupt and enable            ``c_irq_raised``, ``c_irq_masked``,
by a clear and by the enable                                        ``c_irq_dropped_by_clear``,
                                                                    ``c_irq_dropped_by_enable`` (mon)
upset counter: several registers    sticky bits and counter,        ``c_count_several_at_once``, ``c_count_saturated``,
at one edge, saturation, clear, a   counter saturation              ``c_count_cleared``, ``c_count_cleared_with_upset``
count at the clear                                                  (mon)
back-to-back accesses, a write      back to back, random            ``c_back_to_back``, ``c_write_then_read_same`` (apb)
then a read of the same register    back-to-back traffic
reset in a setup phase, in a        reset in a transfer, reset in   ``c_reset_in_setup``, ``c_reset_in_read_access``,
read's and in a write's access      a read, random traffic          ``c_reset_in_write_access`` (apb)
phase
replica upsets while ``rst_n`` is   upsets in reset                 ``c_upset_in_reset`` (regs); ``c_upset_in_reset``
low                                                                 (lock); ``c_irq_en_upset_in_reset`` (mon)
an upset in each unprotected flop   unprotected upsets, with the    ``c_setup_flag_upset``,
but the status registers            checkers                        ``c_read_data_upset_outside_read``,
                                                                    ``c_read_data_upset_in_read`` (apb);
                                                                    ``c_sticky_upset_set``, ``c_sticky_upset_cleared``,
                                                                    ``c_count_upset``, ``c_irq_upset`` (mon)
an upset in a status register       status upset                    none: no checker holds the status words; the test
                                                                    checks the word read
==================================  ==============================  ====================================================

Checkers: apb is ``cb_apb_chk``, regs ``cb_regs_chk``, lock ``cb_lock_chk``,
mon ``cb_mon_chk``; a point inside a per-register generate loop is one
point over all registers. A transfer succeeds when its access phase has
``pslverr`` low (and, for a write, a strobed lane). A register's reset value
is read when a successful read of it comes before any successful write to
it since reset; every such read is compared with the model. The status
registers' reset value 0 cannot be read: the first setup phase out of reset
sees the words sampled at its starting edge. A reset falls in a phase when
``rst_n`` is sampled high at the edge that starts the phase's cycle and low
at the edge that ends it.

The upsets of the unprotected flops are deposited just after a clock edge,
in the design and in the model alike, and each test checks the effect the
table of unprotected registers above gives: a cleared setup flag refuses
the access phase's write, a set one lets one access without a setup phase
through; a read-data bit flipped in a read's access phase returns a wrong
word, outside a read makes ``prdata`` nonzero for one cycle; a status bit
flipped in a read's setup phase returns a wrong word for that read; a sticky
bit set by an upset raises a spurious interrupt, one cleared loses its
report; a counter bit flipped gives a wrong count that counts on; the
interrupt flop flipped is wrong for one cycle. These tests run on a build
without the checkers; on a build with them, each one but the status upset
must stop at the assertion that watches the flop, and the points in the
last row but one are covered at the falling edge of the upset's cycle,
before that assertion fires at the next rising edge. The same-cycle
double upset and the access without a setup phase are covered at the
falling edge for the same reason.

Upsets while ``rst_n`` is low hit one replica of every TMR register in a
reset cycle after the one in which ``rst_n`` falls, and in the cycle in
which it falls after the sample point: the voted values stay at their reset
values, the next edge (or the falling ``rst_n``) resets the replica, and
after the release no sticky bit is set and the count is zero. An upset in
the last reset cycle behaves the same, with the checkers bound or not:
``cb_mon_chk`` judges the sticky bits and the count against the last
cycle's disagreements only when that cycle was out of reset. Upsets of the
unprotected flops while ``rst_n`` is low are not tested: in RTL simulation
a value deposited into a flop held in asynchronous reset lasts until the
next clock edge, where in the flop itself the asserted reset overrides it
at once.

Implementation
==============

sky130hd, one clock at 50 MHz (20 ns period), slow (ss, 100 C, 1.60 V)
and fast (ff, -40 C, 1.95 V) corners, ``sky130_fd_sc_hd__buf_4`` driving
every input and 15 fF on every output (``flow/cfg_bank/``). Every port but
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

One layout run at the defaults, ``make pnr-cfg_bank``:

================================  ============================================
figure                            value
================================  ============================================
``flow/pnr_check.py``             PASS
routed nets                       9,038, none unrouted
router DRC violations             0
setup slack, slow / fast          +0.344 ns / +5.097 ns
hold slack, slow / fast           +0.852 ns / +0.096 ns
cells (without fill cells)        11,814, of them 2,805 tap cells and 958
                                  delay cells
flops                             1,378 (1,078 with reset, 300 with set)
worst setup path (slow and fast)  ``paddr[1]`` -> ``pslverr``
================================  ============================================

The worst setup path is the zero-wait slave's combinational decode from
``paddr`` to ``pslverr`` (see APB transfers). Since ``paddr`` may change at
the edge and ``pslverr`` must hold 1.0 ns after it at the fast corner
(0.901 ns plus the hold uncertainty), the hold repair put delay cells on
that path, and at the slow corner it arrives at 13.16 ns against 13.50 ns
required (the output delay being 6 ns). The routed netlist passes
``make gate-cfg_bank`` (from X through reset, and the APB test against the
register model).

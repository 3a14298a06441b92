==============================================
safe_seq: watchdog and safe-mode sequencer
==============================================

.. contents::
   :local:
   :depth: 1

Overview
========

safe_seq guards the spectrometer's readout controller and takes the
instrument to a safe state. A windowed watchdog expects a kick from the
controller's software inside a window of ticks, with a key that alternates
between two values. A late, early or wrongly keyed kick, an enabled external
fault input (for example nibble_scrub's ``uncorr_pulse`` or ``tmr_err``) or a
software safe-mode request is a fault. A fault raises a warning; unless a
good kick answers it, the sequencer switches the detector high voltage off,
waits for the high voltage to ramp down, switches the readout off, resets
the readout controller and waits in SAFE for an exit command. Faults that
repeat without a good kick in between latch the block, with the controller
held in reset, until a ground command. A missed fault and a spurious safe
entry are both failures of the block, so every bit of control state is held
in triple modular redundancy (TMR) with the shared primitives ``ns_tmr_reg``
and ``ns_majority``, and no unprotected flop exists.

::

                 kick, kick_key          fault_in, fault_en,
          win_open_ticks, timeout_ticks  fault_fatal, safe_req
                        |                         |
   +-------------+  +---v----------+  win_flt_   +v-------------+
   | wd_prescaler|  | wd_window    |  cause_c    | wd_fault_in  |
   | tick counter|->| tick count,  |------------>| enables,     |
   | (TMR)       |  | expected key |             | classes,     |
   +--^------+---+  | (TMR)        |             | priority     |
      |      |      +--^-------+---+             +--+--------+--+
      |      | tick    |       | win_seq_good_c     |        | flt_all_event_c
      |      +---------|-------|------+             |        | flt_cause_code_c
      |                |       |      |   event,    |        | flt_cause_set_c
      | restart        | run,  |  +---v---v-----+ fatal     |
      +----------------+ warn  +->| wd_seq       |<---+   +--v-----------+
                       +----------| state, step  |        | wd_cause     |
   warn_ticks, ramp_ticks,        | timer, repeat|        | first, last, |
   reset_ticks, cmd_key,  ------->| count, HV on,|        | seen, count  |
   cmd_exit, cmd_hv_on,           | fatal (TMR)  |        | (TMR)        |
   cmd_ground                     +--+--+--+--+--+        +--+--+--+--+--+
                                     |  |  |  |              |  |  |  |
        hv_en, readout_en, ctrl_rst_n,  warn,       first_cause, last_cause,
        seq_state, repeat_count                     cause_seen, fault_count
                                                    (cause_clr in)

One clock, ``clk`` (50 MHz). One reset, ``rst_n``, active low, asserted
asynchronously; its deassertion must be synchronous to ``clk`` and comes
from the system's reset controller, as for nibble_scrub. Every input must
be synchronous to ``clk``; the block holds no synchronizer. Timing inputs
(window, timeout, warning, ramp-down and reset times) normally come from
cfg_bank and may change at any time: each is used as it is in each cycle.

TMR as in "A Portable, Compact, and Fault-Tolerant Processor for Spaceflight
Applications", section 4.1.

Parameters
==========

=================  ==============  ====================================================
name               default         rule
=================  ==============  ====================================================
``PRESCALE``       50000           clock cycles per tick, 1 to ``2**24``
                                   (50000: 1 ms at 50 MHz)
``TIME_W``         16              width of every time input (in ticks), 1 to 16
``NUM_FAULT``      8               external fault inputs, 1 to 16
``REPEAT_LIMIT``   3               fault episodes without a good kick that latch,
                                   1 to 15
``COUNT_W``        8               fault counter width, 1 to 16
``TMR_CTRL``       1               1: three replicas and voters; 0: one copy
``KEY_A``          ``16'h5AA5``    first kick key after reset and after SAFE
``KEY_B``          ``16'hA55A``    second kick key
``EXIT_KEY``       ``16'h3C96``    key of the exit command
``HV_KEY``         ``16'h96C3``    key of the high-voltage command
``GROUND_KEY``     ``16'hC33C``    key of the ground command
=================  ==============  ====================================================

The five keys must be pairwise distinct and none may be ``16'h0000`` or
``16'hFFFF``, so that a bus stuck at either level is never a good key. An
illegal parameter set stops elaboration with a message.

Derived widths (in ``wd_pkg``, functions of the parameters):

==================  ====================================  ==========================
name                value                                 meaning
==================  ====================================  ==========================
``PRESC_W``         ``max(1, clog2(PRESCALE))``           prescaler counter width
``REPEAT_W``        ``clog2(REPEAT_LIMIT + 1)``           repeat counter width
``NUM_CAUSE``       ``NUM_FAULT + 5``                     bits of ``cause_seen``
==================  ====================================  ==========================

Fixed constants of ``wd_pkg``: ``KEY_W`` = 16 (every key),
``CAUSE_W`` = 5 (cause codes), ``STATE_W`` = 3 (sequencer state).

The second parameter set that lint and elab build (``small``): ``PRESCALE``
3, ``TIME_W`` 4, ``NUM_FAULT`` 3, ``REPEAT_LIMIT`` 2, ``COUNT_W`` 3,
``TMR_CTRL`` 0.

Ports
=====

Every output comes from flops through the majority voter (one flop with
``TMR_CTRL`` = 0); no path runs from an input to an output, so every input
change shows at the outputs one cycle later at the earliest.

``hv_en``, ``readout_en``, ``ctrl_rst_n`` and ``warn`` are one flop each
(``u_seq.u_out_tmr``), loaded at every edge with the decode of the next
state, so that they change exactly when the state does and have no logic
after the voter: a majority of three flops that switch together switches
once, so the outputs do not glitch and may drive the high-voltage interface
and the controller's reset directly. ``ctrl_rst_n``'s reset value is 0:
it falls at once when ``rst_n`` is asserted, and rises only at a rising
edge of ``clk`` (see Reset), so a controller whose reset pin it drives
leaves reset at a clock edge. ``seq_state``, ``repeat_count`` and the
cause outputs are voted register values (several bits, to be sampled with
``clk``).

===================  =====  ===============  ================================================  ==========
port                 dir    width            meaning                                           reset
===================  =====  ===============  ================================================  ==========
``clk``              in     1                the one clock                                     \-
``rst_n``            in     1                asynchronous assert, synchronous release          \-
``kick``             in     1                watchdog kick strobe                              \-
``kick_key``         in     16               key of the kick, valid with ``kick``              \-
``win_open_ticks``   in     ``TIME_W``       ticks after a restart at which the window opens   \-
``timeout_ticks``    in     ``TIME_W``       ticks after a restart at which the watchdog       \-
                                             times out
``fault_in``         in     ``NUM_FAULT``    fault inputs, high for each cycle of a fault      \-
``fault_en``         in     ``NUM_FAULT``    1: fault input i is watched                       \-
``fault_fatal``      in     ``NUM_FAULT``    class of fault input i: 1 non-recoverable,        \-
                                             0 recoverable
``safe_req``         in     1                software safe-mode request strobe                 \-
                                             (non-recoverable)
``warn_ticks``       in     ``TIME_W``       warning time                                      \-
``ramp_ticks``       in     ``TIME_W``       high-voltage ramp-down time                       \-
``reset_ticks``      in     ``TIME_W``       readout controller reset time                     \-
``cmd_key``          in     16               key of the command strobes                        \-
``cmd_exit``         in     1                exit command strobe (``EXIT_KEY``)                \-
``cmd_hv_on``        in     1                high-voltage-on command strobe (``HV_KEY``)       \-
``cmd_ground``       in     1                ground command strobe (``GROUND_KEY``)            \-
``cause_clr``        in     1                clears the cause registers and the counter        \-
``hv_en``            out    1                detector high-voltage enable                      0
``readout_en``       out    1                readout enable                                    1
``ctrl_rst_n``       out    1                readout controller reset, active low              0
``warn``             out    1                warning, high in WARN                             0
``seq_state``        out    3                sequencer state (``state_e`` encoding)            ``RUN``
``repeat_count``     out    ``REPEAT_W``     fault episodes since the last good kick           0
``first_cause``      out    5                cause code of the first fault since cleared       0
``last_cause``       out    5                cause code of the latest fault                    0
``cause_seen``       out    ``NUM_CAUSE``    one sticky bit per cause source                   0
``fault_count``      out    ``COUNT_W``      fault events since cleared, saturating            0
===================  =====  ===============  ================================================  ==========

A strobe is high for one cycle per event; an input held high is one event
in each cycle. ``kick_key`` and ``cmd_key`` are looked at only in a cycle
with their strobe. ``fault_en`` and ``fault_fatal`` are static settings from
cfg_bank but are used as they are in each cycle. The three command strobes
share ``cmd_key``; since the keys are distinct, at most one of them can be
accepted in a cycle, and each is accepted only in the state given below.

Time base
=========

Every time in the block is a number of ticks of ``wd_prescaler``. A
**segment** starts in the first cycle out of reset, in the first cycle of
every new sequencer state, and in the cycle after a good kick in RUN; these
are the **restarts**. In a restart's cycle (the last cycle of the old
segment) ``seq_all_restart_c`` is high, and the prescaler and the tick
counters of the window and the sequencer are 0 in the next cycle, the
segment's cycle 0.

Let ``P`` = ``PRESCALE``, and number the cycles of a segment k = 0, 1, 2,
...:

* the prescaler counter is ``k mod P``; a **tick** is a cycle with the
  counter at ``P - 1``, that is k = P-1, 2P-1, 3P-1, ... (with ``P`` = 1
  every cycle is a tick and no prescaler flop exists);
* a tick counter (``wd_window``'s or ``wd_seq``'s) holds the number of ticks
  in the cycles before cycle k: ``floor(k / P)``;
* a time of ``T`` ticks has **expired** in cycle k when the tick counter
  is at least ``T``, that is from cycle ``k = T * P`` on.

A timed state therefore lasts exactly ``T * P + 1`` cycles: cycles 0 to
``T * P``, the last being the one in which the time has expired. ``T`` = 0
gives one cycle. The comparison is "at least", so lowering a time input
below the count in progress expires it in that cycle. A tick counter never
passes ``2**TIME_W - 1``: reaching any ``T`` ends its segment.

Example, ``P`` = 3, a state with ``T`` = 2 (7 cycles)::

   segment cycle k   0   1   2   3   4   5   6   0
   prescaler         0   1   2   0   1   2   0   0
   tick              _   _   ~   _   _   ~   _   _
   tick counter      0   0   0   1   1   1   2   0
   expired           _   _   _   _   _   _   ~   _
   state             < timed state             >< next

Watchdog window
===============

The watchdog runs only in RUN. Its tick counter counts from the RUN
segment's start; the expected key is ``KEY_A`` after reset and on every
entry to RUN from SAFE (it is forced to ``KEY_A`` in SAFE_ENTRY, SAFE and
LATCHED) and changes between ``KEY_A`` and ``KEY_B`` at every good kick. A
kick in RUN in segment cycle k, with ``W`` = ``win_open_ticks`` and ``T`` =
``timeout_ticks``:

==================================  ==================================  ======================
kick in cycle k of the segment      result                              cause
==================================  ==================================  ======================
k >= T*P (timeout cycle)            timeout; the kick is ignored        ``CAUSE_WD_TIMEOUT``
k < T*P, key not the expected one   wrong-key fault                     ``CAUSE_WD_KEY``
k < T*P, expected key, k < W*P      early-kick fault                    ``CAUSE_WD_EARLY``
W*P <= k < T*P, expected key        good kick: restart, key changes     none
==================================  ==================================  ======================

The **timeout** fires in cycle ``k = T * P`` of the RUN segment when no kick
restarted it: that cycle is a fault event whether or not a kick comes in it;
**a kick in the same cycle as the timeout is ignored** (it neither changes
the key nor adds a cause). The window is open in cycles ``W*P`` to
``T*P - 1``; with ``W`` >= ``T`` it never opens and every kick before the
timeout is early or wrongly keyed. ``T`` = 0 times out in cycle 0 of every
RUN segment. A wrong key is a wrong-key fault wherever the kick falls; only
a kick with the expected key can be early.

A faulty kick (early or wrong key) does not change the expected key. In
WARN the window is not checked: a kick with the expected key is a good kick
(the key changes), a kick with another key is a wrong-key fault, and no
timeout exists. In SAFE_ENTRY, SAFE and LATCHED a kick is ignored.

Kicks around the window, ``P`` = 2, ``W`` = 2, ``T`` = 4; the segment
starts in cycle 0 (``e``: early, ``g``: good, ``t``: timeout)::

   segment cycle k   0   1   2   3   4   5   6   7   8
   tick counter      0   0   1   1   2   2   3   3   4
   window open       _   _   _   _   ~   ~   ~   ~   _
   kick at k gives   e   e   e   e   g   g   g   g   t
   timeout           _   _   _   _   _   _   _   _   ~

One tick before the window opens (k = 2) is early, the first cycle of the
window (k = 4) and its last (k = 7) are good, the timeout cycle (k = 8) is
a timeout. A good kick in cycle k starts a new segment in cycle k+1.

Fault inputs and causes
=======================

Faults are seen only in RUN and WARN (and the illegal-state cause in an
illegal state); in SAFE_ENTRY, SAFE and LATCHED ``fault_in``, ``safe_req``
and kicks are ignored. In a watched cycle the causes are:

* fault input i: ``fault_in[i] & fault_en[i]``, non-recoverable when
  ``fault_fatal[i]`` is 1;
* software request: ``safe_req``, always non-recoverable;
* the watchdog causes above (RUN: timeout, wrong key, early; WARN: wrong
  key), always recoverable;
* illegal state: the sequencer state holds an illegal encoding (any
  state, watched or not).

A cycle with at least one cause is a **fault event**; it is non-recoverable
when any of its causes is. Several causes in one cycle are one event: all
are recorded in ``cause_seen``, and the cause code of the event (for
``first_cause`` and ``last_cause``) is the one of highest priority:

=========  ============================  ==============  ============  ================
priority   cause                         code            seen bit      class
=========  ============================  ==============  ============  ================
1 (high)   fault input 0                 ``16``          5             ``fault_fatal``
\.         fault input i                 ``16 + i``      5 + i         ``fault_fatal``
\.         fault input NUM_FAULT-1       ``15+NUM_F.``   4 + NUM_F.    ``fault_fatal``
\.         watchdog timeout              ``2``           1             recoverable
\.         watchdog wrong key            ``3``           2             recoverable
\.         watchdog early kick           ``1``           0             recoverable
\.         software request              ``4``           3             non-recoverable
lowest     illegal sequencer state       ``5``           4             (goes to
                                                                       SAFE_ENTRY)
\-         none                          ``0``           \-            \-
=========  ============================  ==============  ============  ================

Hardware faults come first since they usually explain a software failure
that follows them; the watchdog causes exclude one another in a cycle.
Codes 6 to 15 and above ``15 + NUM_FAULT`` are never produced.

Cause registers
===============

``wd_cause`` records every fault event at the edge that ends its cycle, so a
fault in cycle c shows in cycle c+1:

* ``first_cause``: loaded with the event's code when it holds ``CAUSE_NONE``;
  otherwise it keeps the first cause since it was last cleared;
* ``last_cause``: loaded with the code of every event;
* ``cause_seen``: the event's cause bits are ORed in (sticky);
* ``fault_count``: adds one per event (per cycle, however many causes) and
  stops at ``2**COUNT_W - 1``.

**Clearing.** ``cause_clr`` high in cycle c clears all four at the edge
ending cycle c; a fault event in the same cycle is recorded after the clear:
``first_cause`` and ``last_cause`` take its code, ``cause_seen`` its bits and
``fault_count`` is 1. Reset clears them too. Nothing else clears them: a
good kick, a safe exit and a ground command leave them, so software always
finds why the block last left RUN.

Sequencer
=========

States (``wd_pkg::state_e``, 3 bits). SAFE_ENTRY is the two steps
``ENTRY_RAMP`` and ``ENTRY_RESET``:

======================  ========  ==========================================================
state                   encoding  meaning
======================  ========  ==========================================================
``ST_RUN``              ``3'd0``  normal operation, watchdog running
``ST_WARN``             ``3'd1``  warning: ``warn`` high for the warning time
``ST_ENTRY_RAMP``       ``3'd2``  SAFE_ENTRY step 1: high voltage off at once, readout on
                                  for the ramp-down time
``ST_ENTRY_RESET``      ``3'd3``  SAFE_ENTRY step 2: readout off, controller reset low
                                  for the reset time
``ST_SAFE``             ``3'd4``  safe: high voltage and readout off, controller released
``ST_LATCHED``          ``3'd5``  latched safe: controller held in reset
``3'd6``, ``3'd7``      illegal   next state ``ST_ENTRY_RAMP``
======================  ========  ==========================================================

::

                  good kick (no fatal cause, no fault this cycle)
             +--------------------------------------------+
             v                                            |
       +-----------+  fault event,   +-----------+        |
   --->|    RUN    |---------------->|   WARN    |--------+
  reset| watchdog  |  repeat < LIMIT | warn = 1  |
       +-----------+                 +-----+-----+
         ^   |  fault event, repeat reaches LIMIT  | warning time expired
         |   +--------------------+    +-----------+
         |                        v    v
         |                  +----------------+     illegal state
         |                  |  ENTRY_RAMP    |<---------- (6, 7)
         |                  |  hv_en = 0     |
         |                  +-------+--------+
         |                          | ramp-down time expired
         |                  +-------v--------+
         |                  |  ENTRY_RESET   |
         |                  |  readout_en=0, |
         |                  |  ctrl_rst_n=0  |
         |                  +---+--------+---+
         |   reset time expired,|        | reset time expired,
         |   repeat < LIMIT     |        | repeat = LIMIT
         |                  +---v---+  +-v---------+
         +------------------| SAFE  |<-|  LATCHED  |
          exit command      +-------+  +-----------+
          (EXIT_KEY)                ground command (GROUND_KEY)

Transitions, evaluated in each cycle from the voted state and the inputs of
that cycle, taking effect at the edge that ends it; the first matching row
of a state applies (``event``: a fault event this cycle, ``good``: a good
kick this cycle, ``fatal``: the WARN visit's non-recoverable flag,
``rep'``: the repeat count after this cycle):

==================  ================================================  ==================
state               condition                                         next state
==================  ================================================  ==================
``ST_RUN``          event and ``rep'`` = ``REPEAT_LIMIT``             ``ST_ENTRY_RAMP``
``ST_RUN``          event                                             ``ST_WARN``
``ST_RUN``          otherwise                                         ``ST_RUN``
``ST_WARN``         good and not ``fatal`` and not event              ``ST_RUN``
``ST_WARN``         warning time expired                              ``ST_ENTRY_RAMP``
``ST_WARN``         otherwise                                         ``ST_WARN``
``ST_ENTRY_RAMP``   ramp-down time expired                            ``ST_ENTRY_RESET``
``ST_ENTRY_RESET``  reset time expired and repeat count >= LIMIT      ``ST_LATCHED``
``ST_ENTRY_RESET``  reset time expired                                ``ST_SAFE``
``ST_SAFE``         ``cmd_exit`` and ``cmd_key == EXIT_KEY``          ``ST_RUN``
``ST_LATCHED``      ``cmd_ground`` and ``cmd_key == GROUND_KEY``      ``ST_SAFE``
illegal (6, 7)      always                                            ``ST_ENTRY_RAMP``
any                 otherwise                                         unchanged
==================  ================================================  ==================

Rules beside the table:

* **Repeat count** (``repeat_count``, ``REPEAT_W`` bits). A **fault episode**
  starts with a fault event in RUN; faults in WARN belong to the episode
  that is running. At an event in RUN the count becomes (0 if a good kick
  is in the same cycle, else the count) + 1, never above ``REPEAT_LIMIT``;
  reaching ``REPEAT_LIMIT`` goes straight to ``ST_ENTRY_RAMP`` (no WARN)
  and ends in LATCHED. A good kick in RUN or WARN sets it to 0 (with an
  event in RUN in the same cycle it then becomes 1); an accepted ground
  command sets it to 0. It is kept through
  SAFE and an exit, so an instrument that faults again after an exit before
  any good kick moves towards the latch.
* **Good kick with a fault.** In RUN a fault event wins over a good kick in
  the same cycle: the kick still changes the key and clears the repeat
  count before the event counts, and the state goes to WARN (or
  ENTRY_RAMP). In WARN an event in the same cycle as a good kick keeps WARN
  (the kick changes the key and clears the repeat count).
* **Non-recoverable flag** (``fatal``). 1 in WARN when any fault event of
  this WARN visit (the one in RUN that started it included) was
  non-recoverable; 0 in every other state. A good kick in WARN with
  ``fatal`` set changes the key and clears the repeat count, but WARN runs
  on to SAFE_ENTRY. No new event restarts the warning time.
* **WARN's last cycle.** A recovering good kick in the cycle in which the
  warning time expires wins: the next state is RUN.
* **High voltage** (``hv_on`` flag). ``cmd_hv_on`` with ``cmd_key ==
  HV_KEY`` in RUN in a cycle without a fault event sets it; ``hv_en`` is
  high from the next cycle. In any other state, or with a fault event in
  the same cycle, the command is refused and changes nothing. The flag is
  cleared whenever the next state is not RUN or WARN; it is kept from RUN
  to WARN and back. A command with a wrong key, or in a state where it does
  not apply, is ignored (no fault).
* **Exit and ground.** An accepted exit command in SAFE in cycle c gives RUN
  in c+1 (``readout_en`` rises in c+1, a new RUN segment starts, the
  expected key is ``KEY_A``). An accepted ground command in LATCHED in
  cycle c gives SAFE in c+1 (``ctrl_rst_n`` rises in c+1). SAFE is never
  left otherwise, except by reset.
* **Illegal state.** A state of 6 or 7 in cycle c (only possible when two or
  three replicas are upset together, or with ``TMR_CTRL`` = 0) leaves the
  outputs in cycle c as the output register holds them (those of the state
  the block was in before; no next state is ever illegal), is a fault event
  with ``CAUSE_SEQ_ILLEGAL`` at the edge ending c, and gives
  ``ST_ENTRY_RAMP`` with a new segment and its outputs in c+1: ``hv_en``
  falls in c+1 at the latest, one cycle later than from a legal state.
  SAFE_ENTRY then runs its full sequence. From LATCHED (repeat count at its
  limit) it ends in LATCHED again.

Outputs, by state: the output register loads these values at the edge that
enters the state, so they hold in every cycle of it (the ``hv_on`` column
is the flag's value in the same cycle). A state planted by several upsets
at once shows the outputs of the state before it until the next edge;
likewise two replicas of the output register upset in the same cycle give
wrong outputs for that cycle only, since the register reloads from the
state at every edge at which the decode differs from it:

==================  ==========  ==============  ==============  ==========
state               ``hv_en``   ``readout_en``  ``ctrl_rst_n``  ``warn``
==================  ==========  ==============  ==============  ==========
``ST_RUN``          ``hv_on``   1               1               0
``ST_WARN``         ``hv_on``   1               1               1
``ST_ENTRY_RAMP``   0           1               1               0
``ST_ENTRY_RESET``  0           0               0               0
``ST_SAFE``         0           0               1               0
``ST_LATCHED``      0           0               0               0
==================  ==========  ==============  ==============  ==========

``seq_state`` is the voted state itself, illegal codes included.

Cycle-exact timing
==================

With a fault event in RUN in cycle c, ``P`` = ``PRESCALE``, warning, ramp-down
and reset times ``Tw``, ``Tr``, ``Ts`` held constant, and no kick or
command:

==============================================  =============================================
cycle                                           what happens
==============================================  =============================================
c                                               fault event (state RUN)
c+1                                             WARN: ``warn`` rises; cause registers show it
c+1 + Tw*P                                      WARN's last cycle
c+2 + Tw*P  =  e                                ENTRY_RAMP: ``warn`` and ``hv_en`` fall
e + Tr*P + 1                                    ENTRY_RESET: ``readout_en`` and
                                                ``ctrl_rst_n`` fall
e + Tr*P + 1 + Ts*P + 1                         SAFE (or LATCHED): ``ctrl_rst_n`` rises
                                                (stays low in LATCHED)
==============================================  =============================================

So ``hv_en`` is low for ``Tr*P + 1`` cycles before ``readout_en`` falls, and
``ctrl_rst_n`` is low for exactly ``Ts*P + 1`` cycles in SAFE_ENTRY. When the
event reaches ``REPEAT_LIMIT``, ENTRY_RAMP starts in c+1 (``e`` = c+1) and
``warn`` never rises.

Full sequence, ``P`` = 2, ``Tw`` = ``Tr`` = ``Ts`` = 1, HV on, a fault input
high in cycle 0, an exit command in cycle 12::

   cycle        0    1    2    3    4    5    6    7    8    9    10   11   12   13
   state        RUN  WARN           RAMP           RESET          SAFE           RUN
   fault_in   ~~~~~\________________________________________________________________
   tick              _    ~    _    _    ~    _    _    ~    _    _    ~    _    _
   warn       _____/~~~~~~~~~~~~~~\_________________________________________________
   hv_en      ~~~~~~~~~~~~~~~~~~~~\_________________________________________________
   readout_en ~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\_____________________________/~~~~
   ctrl_rst_n ~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\______________/~~~~~~~~~~~~~~~~~~~
   last_cause   0    16
   cmd_exit   ____________________________________________________________/~~~~\____
   (cmd_key = EXIT_KEY in cycle 12)

Other edges:

======================================  ======================================
cause in cycle c                        effect
======================================  ======================================
good kick in RUN                        new segment from c+1, key changes
good kick in WARN (recovering)          RUN from c+1, ``warn`` falls in c+1
accepted ``cmd_hv_on`` in RUN           ``hv_en`` rises in c+1
accepted ``cmd_exit`` in SAFE           RUN, ``readout_en`` rises in c+1
accepted ``cmd_ground`` in LATCHED      SAFE, ``ctrl_rst_n`` rises in c+1
``cause_clr``                           cause registers cleared in c+1
reset time expired, repeat at LIMIT     LATCHED in c+1, ``ctrl_rst_n`` stays low
======================================  ======================================

Triple modular redundancy
=========================

With ``TMR_CTRL`` = 1 every register of the block is an ``ns_tmr_reg``:
three replicas, one voter per replica, and voter refresh. Each unit computes
one next value from voter 0's output and loads it into all three replicas
(a disabled replica reloads from its own voter), so an upset of one replica
is healed at the next edge and never reaches an output. With ``TMR_CTRL`` =
0 each is one plain register.

==========================  ==============  ==================  ==================  ===============
register                    unit            instance            bits per replica    reset value
==========================  ==============  ==================  ==================  ===============
prescaler counter           wd_prescaler    ``u_presc_tmr``     ``PRESC_W``         0
window tick counter         wd_window       ``u_ticks_tmr``     ``TIME_W``          0
expected key (0 A, 1 B)     wd_window       ``u_key_tmr``       1                   0 (``KEY_A``)
sequencer state             wd_seq          ``u_state_tmr``     3                   ``ST_RUN``
step tick counter           wd_seq          ``u_step_tmr``      ``TIME_W``          0
repeat count                wd_seq          ``u_repeat_tmr``    ``REPEAT_W``        0
high-voltage flag           wd_seq          ``u_hv_tmr``        1                   0
non-recoverable flag        wd_seq          ``u_fatal_tmr``     1                   0
outputs                     wd_seq          ``u_out_tmr``       4 (``seq_out_t``)   ``SEQ_OUT_RESET``
first cause                 wd_cause        ``u_first_tmr``     5                   0
last cause                  wd_cause        ``u_last_tmr``      5                   0
causes seen                 wd_cause        ``u_seen_tmr``      ``NUM_CAUSE``       0
fault counter               wd_cause        ``u_count_tmr``     ``COUNT_W``         0
==========================  ==============  ==================  ==================  ===============

Instance paths from the top: ``u_prescaler.gen_count.u_presc_tmr`` (absent
with ``PRESCALE`` = 1), ``u_window.u_ticks_tmr``, ``u_window.u_key_tmr``,
``u_seq.u_state_tmr`` and so on, ``u_cause.u_first_tmr`` and so on. In each,
the replicas are ``replica_q[NUM_REP-1:0][WIDTH-1:0]``, writable from the
simulator: replica i is bits ``i*WIDTH +: WIDTH``. ``seq_out_t`` (``wd_pkg``)
is ``{hv_en, readout_en, ctrl_rst_n, warn}``, ``hv_en`` in bit 3;
``SEQ_OUT_RESET`` is ``4'b0100``: the outputs of RUN with the high voltage
off, but the controller held in reset. The output decode starts from
``SEQ_OUT_RUN``, ``4'b0110``, RUN's row with the high voltage off.

**One upset.** A single replica flipped in any bit of any of these registers,
in any state and cycle, changes no output in any cycle: the outputs use
voter 0, which outvotes it, and the next edge reloads the replica from its
voter. The block has no ``tmr_err`` output for this reason; the disagreement
is visible only inside (``mismatch`` of each ``ns_tmr_reg``).

**Unprotected flops.** None: ``wd_fault_in`` is combinational, and every flop
of the other units is a replica of one of the registers above. No upset in
a single flop can raise a fault, enable high voltage or leave SAFE.

**Two or three replicas** of a register upset in the same cycle change the
voted value. The state then behaves as the new value says; an illegal state
goes to ENTRY_RAMP as above. With ``TMR_CTRL`` = 0 a single upset does the
same.

Reset
=====

``rst_n`` low sets at once every register to the reset value in the table
above: state RUN, ``hv_en`` 0, ``readout_en`` 1, ``ctrl_rst_n`` 0, ``warn``
0, expected key ``KEY_A``, counters, causes and flags 0. The first cycle with
``rst_n`` high is cycle 0 of a RUN segment; the watchdog's window and
timeout count from it. High voltage is off after reset until a
``cmd_hv_on``.

The readout controller is held in reset while safe_seq is: ``ctrl_rst_n``
falls when ``rst_n`` is asserted, in any state and at any point of the
cycle (it stays low if it was low, in ENTRY_RESET and LATCHED), and stays
low through cycle 0. The output register loads RUN's row at the edge that
ends cycle 0, so ``ctrl_rst_n`` rises at that rising edge of ``clk`` and
is high from cycle 1: the controller leaves reset one cycle after safe_seq,
at a clock edge, never between edges. The other three outputs take their
reset values at the assertion of ``rst_n``: ``hv_en`` and ``warn`` 0,
``readout_en`` 1 (reset keeps the readout on, as RUN does)::

   clk          __/~~\__/~~\__/~~\__/~~\__/~~\__/~~\__
   rst_n        ~~~~~\_______________/~~~~~~~~~~~~~~~~
   state        LATCHED RUN
   cycle                               0     1     2
   ctrl_rst_n   __________________________/~~~~~~~~~~~
   readout_en   _____/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

(``rst_n`` asserted mid-cycle in LATCHED and released after a rising edge;
cycle 0 ends with the edge at which ``ctrl_rst_n`` rises.)

Units and interfaces
====================

Each unit is one module in ``rtl/safe_seq/``; the file list is
``rtl/safe_seq/safe_seq.f``, which also names the shared TMR primitives in
``rtl/common/``. Between units, signals are named
``source_destination_meaning_stage``: units ``presc`` (wd_prescaler),
``win`` (wd_window), ``flt`` (wd_fault_in), ``seq`` (wd_seq), ``cause``
(wd_cause), or ``all`` for several destinations; stages ``q`` (decoded from
voted flops only) and ``c`` (combinational in the current cycle, from inputs
and flops).

==============  ================================================================
unit            function
==============  ================================================================
wd_pkg          constants, state and cause codes, seen-bit positions, width
                functions, the watchdog cause struct
wd_prescaler    tick counter in ``ns_tmr_reg``, restart, ``presc_all_tick_q``
wd_window       window tick counter and expected key in ``ns_tmr_reg``; kick
                classification, timeout, good kick
wd_fault_in     combinational: enables, classes, software request, watched
                states, cause vector, priority encoder, event and fatal flags
wd_seq          state, step timer, repeat count, HV flag and fatal flag in
                ``ns_tmr_reg``; commands; restarts; output register
wd_cause        first and last cause, causes seen, saturating counter, clear
safe_seq        top, wiring and parameter checks only
==============  ================================================================

Inter-unit signals at the top:

========================  ==================  ==========================================
signal                    type                meaning
========================  ==================  ==========================================
``presc_all_tick_q``      1                   this cycle is a tick
``seq_all_restart_c``     1                   the segment ends with this cycle: state
                                              changes, or a good kick in RUN
``seq_all_run_q``         1                   state is ``ST_RUN``
``seq_all_warn_q``        1                   state is ``ST_WARN``
``seq_flt_illegal_q``     1                   state is illegal (6 or 7)
``win_flt_cause_c``       ``wd_cause_t``      watchdog causes this cycle: ``early``,
                                              ``timeout``, ``wrong_key``
``win_seq_good_c``        1                   good kick this cycle
``flt_all_event_c``       1                   fault event this cycle (to seq and cause)
``flt_seq_fatal_c``       1                   the event is non-recoverable
``flt_cause_code_c``      ``cause_t``         highest-priority cause code, 0 without
                                              an event
``flt_cause_set_c``       ``NUM_CAUSE``       every cause of this cycle, seen-bit order
========================  ==================  ==========================================

Unit port lists
---------------

::

   wd_prescaler #(PRESCALE, TMR_CTRL)
     in  clk, rst_n
     in  seq_all_restart_c
     out presc_all_tick_q

   wd_window #(TIME_W, KEY_A, KEY_B, TMR_CTRL)
     in  clk, rst_n
     in  kick, [15:0] kick_key
     in  [TIME_W-1:0] win_open_ticks, timeout_ticks
     in  presc_all_tick_q, seq_all_restart_c, seq_all_run_q, seq_all_warn_q
     out wd_cause_t win_flt_cause_c
     out win_seq_good_c

   wd_fault_in #(NUM_FAULT)
     in  [NUM_FAULT-1:0] fault_in, fault_en, fault_fatal
     in  safe_req
     in  wd_cause_t win_flt_cause_c
     in  seq_all_run_q, seq_all_warn_q, seq_flt_illegal_q
     out flt_all_event_c, flt_seq_fatal_c
     out cause_t flt_cause_code_c
     out [NUM_CAUSE-1:0] flt_cause_set_c

   wd_seq #(TIME_W, REPEAT_LIMIT, EXIT_KEY, HV_KEY, GROUND_KEY, TMR_CTRL)
     in  clk, rst_n
     in  [TIME_W-1:0] warn_ticks, ramp_ticks, reset_ticks
     in  [15:0] cmd_key
     in  cmd_exit, cmd_hv_on, cmd_ground
     in  presc_all_tick_q, win_seq_good_c, flt_all_event_c, flt_seq_fatal_c
     out seq_all_restart_c, seq_all_run_q, seq_all_warn_q, seq_flt_illegal_q
     out hv_en, readout_en, ctrl_rst_n, warn
     out [2:0] seq_state (a state_e value), [REPEAT_W-1:0] repeat_count

   wd_cause #(NUM_FAULT, COUNT_W, TMR_CTRL)
     in  clk, rst_n
     in  cause_clr
     in  flt_all_event_c, cause_t flt_cause_code_c, [NUM_CAUSE-1:0] flt_cause_set_c
     out cause_t first_cause, cause_t last_cause
     out [NUM_CAUSE-1:0] cause_seen, [COUNT_W-1:0] fault_count

Instance names at the top: ``u_prescaler``, ``u_window``, ``u_fault_in``,
``u_seq``, ``u_cause``.

Assertions
==========

Bound checker modules (``rtl/safe_seq/chk/``, file list ``chk.f``) hold the
concurrent assertions; every simulation binds them with assertions on. Every
property is off while ``rst_n`` is low. The properties that the formal proofs
take, each also a concurrent assertion run in Verilator:

* **HV only in RUN and WARN**: ``hv_en`` implies ``seq_state`` is ``ST_RUN``
  or ``ST_WARN``.
* **Readout after the ramp-down**: when ``readout_en`` falls, ``hv_en`` was
  low in each of the ``ramp_ticks * PRESCALE + 1`` cycles before (with
  ``ramp_ticks`` constant since the HV fell).
* **Controller reset**: ``ctrl_rst_n`` is low exactly in ``ST_ENTRY_RESET``,
  in ``ST_LATCHED`` and in cycle 0 after reset; each low pulse that ends in
  SAFE lasts exactly ``reset_ticks * PRESCALE + 1`` cycles (``reset_ticks``
  constant through it); in LATCHED it is always low.
* **SAFE is left only on a correct exit**: ``seq_state`` was ``ST_SAFE`` in
  the previous cycle and is not now implies ``cmd_exit`` and ``cmd_key ==
  EXIT_KEY`` in the previous cycle (and the state is ``ST_RUN``).
* **One replica upset changes no output** (formal, with a free upset of one
  replica of every TMR register).

Further invariants for the checkers: the state is never illegal (outside
tests that plant one); ``warn`` exactly in WARN; ``readout_en`` rises only
into RUN; ``hv_en`` rises only in RUN, one cycle after an accepted
``cmd_hv_on``; the repeat count never exceeds ``REPEAT_LIMIT``; LATCHED is
entered only from ENTRY_RESET with the repeat count at its limit and left
only after a correct ground command; ``fault_count`` steps by at most one
per cycle, holds at its maximum, goes to 0 or 1 after ``cause_clr``;
``first_cause`` changes only from 0 or after ``cause_clr``; ``cause_seen``
bits fall only after ``cause_clr``; with ``TMR_CTRL`` = 1 no
``mismatch`` lasts two cycles without a new upset; the four registered
outputs equal the output table's row of the voted state (and ``hv_on``) in
every cycle but cycle 0 after reset, in which they hold the reset value
(RUN's row with ``ctrl_rst_n`` 0); ``ctrl_rst_n`` rises only at a rising
edge of ``clk`` with ``rst_n`` high (an immediate assertion at each of its
rising edges, since a concurrent one clocked by ``clk`` cannot see a change
between edges). A state planted into all replicas breaks
the last rule, and those above that name the state, in its own cycle only.

Formal proofs
=============

``make formal-safe_seq`` runs SymbiYosys in prove mode on two harnesses in
``tests/safe_seq/formal/``, every task within a 120 s limit, at
``TIME_W`` 3, two fault inputs, ``REPEAT_LIMIT`` 2 and ``COUNT_W`` 3. The only
assumption is a reset in the first cycle; every other input is free.

==================  ===============================================  ===========================
task                proves                                           concurrent assertion
==================  ===============================================  ===========================
``wd_block``        high voltage only in RUN and WARN; readout       ``wd_formal_props_chk``:
p3_tmr0, p3_tmr1,   enable falls only after the high voltage has     ``a_hv_run_warn``,
p1_tmr0 (abc pdr,   been off for the ramp-down time; the controller  ``a_readout_after_ramp``,
``PRESCALE`` 3, 1)  reset low exactly in ENTRY_RESET and LATCHED,    ``a_ctrl_rst_states``,
                    and for exactly the reset time; SAFE left only   ``a_ctrl_rst_time``,
                    in the cycle after a correct exit command        ``a_safe_exit``
``wd_tmr`` p3, p1   a clean instance and one with any single         ``wd_vote_chk``:
(k-induction,       replica bit of any TMR register inverted in any  ``a_vote_masks_upset``
bitwuzla)           cycle drive equal outputs; the script fails      (every ``ns_tmr_reg``)
                    unless it inserted one inverter per replica bit
                    (120, 114 at ``PRESCALE`` 1)
==================  ===============================================  ===========================

Test plan and cover points
==========================

The model and benches in ``tests/safe_seq/`` are written from this document
by someone other than the designer; every output is compared with the model
in every cycle, at five builds (the defaults, ``PRESCALE`` 3 with 4-bit
times, ``PRESCALE`` 1 with 16-bit times and a repeat limit of 1, 16 fault
inputs with the limit 15, a 16-bit counter with other keys, and the reduced
set without TMR). Cover points are in ``wd_top_chk`` and ``wd_tmr_chk``;
``make coverage-safe_seq`` fails unless each is hit.

=========================  ====================================================================
feature                    cover points
=========================  ====================================================================
states                     ``c_in_run``, ``c_in_warn``, ``c_in_entry_ramp``, ``c_in_entry_reset``,
                           ``c_in_safe``, ``c_in_latched``
kicks                      ``c_good_kick_run``, ``c_good_kick_with_fault``, ``c_warn_recovered``,
                           ``c_warn_kick_not_recovering``, ``c_early``, ``c_wrong_key_run``,
                           ``c_wrong_key_warn``, ``c_timeout``, ``c_kick_at_timeout``,
                           ``c_kick_ignored``
faults                     ``c_fault_recoverable``, ``c_fault_fatal``, ``c_fault_disabled``,
                           ``c_fault_ignored``, ``c_several_causes``, ``c_safe_req``
transitions                ``c_run_to_warn``, ``c_run_to_ramp``, ``c_warn_expired``,
                           ``c_ramp_to_reset``, ``c_reset_to_safe``, ``c_reset_to_latched``,
                           ``c_safe_exit``, ``c_ground``
commands                   ``c_exit_refused``, ``c_exit_elsewhere``, ``c_ground_refused``,
                           ``c_hv_on``, ``c_hv_refused_key``, ``c_hv_refused_warn``,
                           ``c_hv_refused_event``, ``c_hv_refused_safe``, ``c_hv_kept_in_warn``,
                           ``c_hv_off_at_entry``
cause registers            ``c_clear_alone``, ``c_clear_with_event``, ``c_count_saturated``,
                           ``c_repeat_at_limit``
times at 0 and maximum     ``c_timeout_zero``, ``c_timeout_max``, ``c_warn_zero``, ``c_warn_max``,
                           ``c_ramp_zero``, ``c_ramp_max``, ``c_reset_zero``, ``c_reset_max``
reset in each state        ``c_reset_in_run``, ``c_reset_in_warn``, ``c_reset_in_entry_ramp``,
                           ``c_reset_in_entry_reset``, ``c_reset_in_safe``, ``c_reset_in_latched``
TMR                        ``c_upset_healed`` (every replica bit of all 13 registers in all six
                           states)
=========================  ====================================================================

States planted into all replicas run without the checkers (the output-table
rule fails, as specified, in the planted cycle); 15 checker-trip tests plant
states and registers that must stop the run at a named assertion. The
reset test asserts ``rst_n`` between two clock edges in ENTRY_RESET and in
LATCHED, at several points of the cycle, and probes ``ctrl_rst_n`` inside
each cycle until after the release.

Implementation
==============

sky130hd, one clock at 50 MHz (20 ns period), slow (ss, 100 C, 1.60 V)
and fast (ff, -40 C, 1.95 V) corners, ``sky130_fd_sc_hd__buf_4`` driving
every input and 15 fF on every output, as for the other blocks
(``flow/safe_seq/``). Every port but ``clk`` has a maximum delay for setup
and a minimum delay for hold:

====================  ===========  ==========  ====================================
ports                 setup (max)  hold (min)  reason of the minimum
====================  ===========  ==========  ====================================
every input,          6 ns         0 ns        the drivers' minimum
``rst_n`` included                             clock-to-output, not known
                                               (neighbours not named)
every output but      6 ns         -0.901 ns   minus the largest hold requirement
``ctrl_rst_n``                                 of sky130hd's rising-edge flip-flops
                                               (``dfstp_2``, slow corner; 0.039 ns
                                               at the fast corner)
``ctrl_rst_n``        6 ns         -3.091 ns   minus the largest removal time of a
                                               sky130hd flop's reset pin
                                               (``dfrtp_2``, ``dfrtp_4``,
                                               ``dfrbp_2``, slow corner; 0.599 ns
                                               at the fast corner), since it may
                                               drive the controller's reset
                                               directly
====================  ===========  ==========  ====================================

The flow repairs hold to a margin of 0.1 ns (``HOLD_SLACK_MARGIN``), which
covers the change from the estimated parasitics of the repair to the routed
ones.

One layout run at the defaults, ``make pnr-safe_seq``:

================================  ============================================
figure                            value
================================  ============================================
``flow/pnr_check.py``             PASS
routed nets                       2,070, none unrouted
router DRC violations             0
setup slack, slow / fast          +2.459 ns / +9.909 ns
hold slack, slow / fast           +0.737 ns / +0.063 ns
cells (without fill cells)        2,494, of them 592 tap cells and 292 delay
                                  cells
flops                             273 (270 with reset, 3 with set)
worst setup path (slow and fast)  ``u_seq.u_out_tmr.replica_q[5]$_DFF_PN0_/Q``
                                  -> ``ctrl_rst_n``
================================  ============================================

The worst setup path is the removal requirement's price: to keep
``ctrl_rst_n`` 3.19 ns after the edge at the fast corner (3.091 ns plus the
hold uncertainty), the hold repair put six delay cells and a delay buffer
after the output voter (7.4 ns at the slow corner) and one delay cell
before it, on one replica; the output arrives at 11.04 ns against 13.50 ns
required (the output delay being 6 ns). Every other output and the input
paths have more slack. The delay cells are buffers, so the voted output still switches
once per state change. The routed netlist passes ``make gate-safe_seq``
(from X through reset, and the top-level test against the model).
